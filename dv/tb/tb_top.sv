module tb_top
  import bfs_pkg::*;
#(
`ifdef TB_POINT_SMALL
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned MAX_CHAIN_LEN = 64,
    parameter int unsigned RS_T = 2,
    parameter int unsigned SHIFT_DIV = 4,
    parameter int unsigned GRANT_IDLE_LOG2 = 24,
    parameter int unsigned NUM_MEMS = 1,
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned MBIST_BUS_STAGES = 0,
    parameter int unsigned PUF_REPEAT = 5,
    parameter logic [7:0][4:0] MEM_ADDR_BITS = {5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd8},
    parameter logic [7:0][6:0] MEM_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd16},
    parameter logic [7:0][3:0] MEM_COL_MUX = {4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd4},
    parameter int unsigned NUM_CORES = 8,
    // eight chains a core need 38 cells a chain to hold the mission flops
    parameter int unsigned CORE_CHAIN_LENGTH = 38,
`elsif TB_POINT_STAGGER
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned MAX_CHAIN_LEN = 64,
    parameter int unsigned RS_T = 2,
    parameter int unsigned SHIFT_DIV = 6,
    parameter int unsigned GRANT_IDLE_LOG2 = 24,
    parameter int unsigned NUM_MEMS = 1,
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned MBIST_BUS_STAGES = 0,
    parameter int unsigned PUF_REPEAT = 5,
    parameter logic [7:0][4:0] MEM_ADDR_BITS = {5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd8},
    parameter logic [7:0][6:0] MEM_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd16},
    parameter logic [7:0][3:0] MEM_COL_MUX = {4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd4},
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned CORE_CHAIN_LENGTH = 38,
`elsif TB_POINT_IDLE
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned MAX_CHAIN_LEN = 64,
    parameter int unsigned RS_T = 2,
    parameter int unsigned SHIFT_DIV = 4,
    parameter int unsigned GRANT_IDLE_LOG2 = 12,
    parameter int unsigned NUM_MEMS = 2,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned MBIST_BUS_STAGES = 1,
    parameter int unsigned PUF_REPEAT = 11,
    parameter logic [7:0][4:0] MEM_ADDR_BITS = {5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd8, 5'd10},
    parameter logic [7:0][6:0] MEM_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd8, 7'd16},
    parameter logic [7:0][3:0] MEM_COL_MUX = {4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd4, 4'd8},
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned CORE_CHAIN_LENGTH = 32,
`elsif TB_POINT_LARGE
    parameter int unsigned NUM_CHAINS = 512,
    parameter int unsigned NUM_CHANNELS = 16,
    parameter int unsigned MAX_CHAIN_LEN = 4096,
    parameter int unsigned RS_T = 8,
    parameter int unsigned SHIFT_DIV = 6,
    parameter int unsigned GRANT_IDLE_LOG2 = 24,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned MBIST_BUS_STAGES = 2,
    parameter int unsigned PUF_REPEAT = 9,
    parameter logic [7:0][4:0] MEM_ADDR_BITS = {5'd7, 5'd8, 5'd6, 5'd9, 5'd8, 5'd7, 5'd6, 5'd10},
    parameter logic [7:0][6:0] MEM_WIDTH = {7'd64, 7'd32, 7'd16, 7'd8, 7'd64, 7'd32, 7'd16, 7'd8},
    parameter logic [7:0][3:0] MEM_COL_MUX = {4'd8, 4'd4, 4'd8, 4'd4, 4'd8, 4'd4, 4'd8, 4'd4},
    parameter int unsigned NUM_CORES = 1,
    parameter int unsigned CORE_CHAIN_LENGTH = 32,
`elsif TB_POINT_MID
    parameter int unsigned NUM_CHAINS = 128,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned MAX_CHAIN_LEN = 256,
    parameter int unsigned RS_T = 3,
    parameter int unsigned SHIFT_DIV = 4,
    parameter int unsigned GRANT_IDLE_LOG2 = 24,
    parameter int unsigned NUM_MEMS = 3,
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned MBIST_BUS_STAGES = 1,
    parameter int unsigned PUF_REPEAT = 7,
    parameter logic [7:0][4:0] MEM_ADDR_BITS = {5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd7, 5'd6, 5'd9},
    parameter logic [7:0][6:0] MEM_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd64, 7'd32, 7'd8},
    parameter logic [7:0][3:0] MEM_COL_MUX = {4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd4, 4'd4, 4'd8},
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned CORE_CHAIN_LENGTH = 32,
`else
    parameter int unsigned NUM_CHAINS = 256,
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned MAX_CHAIN_LEN = 1024,
    parameter int unsigned RS_T = 4,
    parameter int unsigned SHIFT_DIV = 4,
    parameter int unsigned GRANT_IDLE_LOG2 = 24,
    parameter int unsigned NUM_MEMS = 4,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned MBIST_BUS_STAGES = 1,
    parameter int unsigned PUF_REPEAT = 11,
    parameter logic [7:0][4:0] MEM_ADDR_BITS = {5'd0, 5'd0, 5'd0, 5'd0, 5'd11, 5'd8, 5'd10, 5'd12},
    parameter logic [7:0][6:0] MEM_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd8, 7'd16, 7'd64, 7'd32},
    parameter logic [7:0][3:0] MEM_COL_MUX = {4'd0, 4'd0, 4'd0, 4'd0, 4'd8, 4'd4, 4'd4, 4'd8},
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned CORE_CHAIN_LENGTH = 32,
`endif
    parameter int unsigned CHAIN_PORT = 512,
    parameter int unsigned CHANNEL_PORT = 16,
    parameter int unsigned ENABLE_PORT = 4 * MAX_CORES
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    core_rst_n,
    output logic                    alarm_o,
    output logic                    irq_o,
    // tap
    input  logic                    tck,
    input  logic                    tms,
    input  logic                    tdi,
    input  logic                    trst_n,
    output logic                    tdo,
    output logic                    tdo_oe,
    // scan pins
    // ports are sized for the largest point, so a smaller build leaves the upper bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CHANNEL_PORT-1:0] scan_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CHANNEL_PORT-1:0] scan_out,
    output logic                    scan_strobe,
    // core ports as the block sees them
    output logic [  CHAIN_PORT-1:0] chain_in,
    output logic [  CHAIN_PORT-1:0] chain_out,
    output logic                    core_scan_enable,
    output logic [ ENABLE_PORT-1:0] core_clock_enable,
    output logic                    quiesce_req,
    output logic                    quiesce_ack,
    input  logic                    quiesce_ack_block,
    // wrapper serial port and override as the block drives and sees them
    output logic                    wsp_wrstn,
    output logic                    wsp_select_wir,
    output logic                    wsp_shift,
    output logic                    wsp_capture,
    output logic                    wsp_update,
    output logic                    wsp_si,
    output logic                    wsp_so,
    output logic                    core_wrap_flush,
    // core mission side and faults
    input  logic                    mission_valid,
    output logic                    mission_ready,
    input  logic [            31:0] mission_data,
    input  logic                    secret_load,
    input  logic [           127:0] secret_data,
    output logic                    mission_result_valid,
    output logic [            31:0] mission_result,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  CHAIN_PORT-1:0] stuck_mask,
    input  logic [  CHAIN_PORT-1:0] stuck_value,
    /* verilator lint_on UNUSEDSIGNAL */
    // core complex faults
    input  logic [             7:0] wrap_reset_stuck,
    input  logic [             1:0] wsp_so_stuck,
    input  logic [             7:0] wrap_update_stuck,
    input  logic [             7:0] wrap_skip,
    input  logic [             1:0] ic_fault_kind,
    input  logic [             2:0] ic_fault_link,
    input  logic [             5:0] ic_fault_wire,
    input  logic [             5:0] ic_fault_wire2,
    input  logic                    ic_fault_value,
    // apb
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            11:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [            31:0] prdata,
    output logic                    pslverr,
    // otp
    output logic                    otp_req_valid,
    input  logic                    otp_req_ready,
    output logic                    otp_req_write,
    output logic [             8:0] otp_req_addr,
    output logic [            31:0] otp_req_wdata,
    input  logic                    otp_rsp_valid,
    input  logic [            31:0] otp_rsp_rdata,
    input  logic                    otp_rsp_error,
    // entropy
    input  logic                    entropy_valid,
    output logic                    entropy_ready,
    input  logic [            31:0] entropy_data,
    // puf macro and device key
    output logic                    puf_req_valid,
    input  logic                    puf_req_ready,
    output logic [             6:0] puf_req_addr,
    input  logic                    puf_rsp_valid,
    input  logic [            31:0] puf_rsp_data,
    output logic [           127:0] device_key_o,
    output logic                    device_key_valid_o,
    // memories: functional port, fault port and checkers
    input  logic [             2:0] func_mem,
    input  logic                    func_en,
    input  logic                    func_write,
    input  logic [            15:0] func_addr,
    input  logic [            63:0] func_wdata,
    output logic [            63:0] func_rdata,
    input  logic [             2:0] fault_mem,
    input  logic                    fault_write,
    input  logic                    fault_clear,
    input  logic [             2:0] fault_index,
    input  tb_mem_pkg::sram_fault_t fault_word,
    output logic [           255:0] repair_view,
    output logic [            31:0] read_before_write,
    // memory test bus at the block
    output logic [            63:0] mbist_bus,
    // configuration of this build
    output logic [            31:0] point_num_chains,
    output logic [            31:0] point_num_channels,
    output logic [            31:0] point_max_chain_len,
    output logic [            31:0] point_rs_t,
    output logic [            31:0] point_shift_div,
    output logic [            31:0] point_grant_idle_log2,
    output logic [            31:0] point_core_chain_length,
    output logic [            31:0] point_num_mems,
    output logic [            31:0] point_spare_rows,
    output logic [            31:0] point_mbist_bus_stages,
    output logic [            39:0] point_mem_addr_bits,
    output logic [            63:0] point_mem_width,
    output logic [            31:0] point_mem_col_mux,
    output logic [            31:0] point_puf_repeat,
    output logic [            31:0] point_num_cores
);

  localparam cfg_t TB_CFG = '{
      NUM_CHAINS: NUM_CHAINS,
      NUM_CHANNELS: NUM_CHANNELS,
      MAX_CHAIN_LEN: MAX_CHAIN_LEN,
      RS_T: RS_T,
      CAPTURE_GROUPS: 4,
      LBIST_SEEDS: 16,
      FLUSH_VERIFY: 64,
      GRANT_IDLE_LOG2: GRANT_IDLE_LOG2,
      SHIFT_DIV: SHIFT_DIV,
      ATTEMPT_SLOTS: 64,
      LIFETIME_FAIL_LIMIT: 16,
      POWER_FAIL_LIMIT: 3,
      NUM_MEMS: NUM_MEMS,
      SPARE_ROWS: SPARE_ROWS,
      MBIST_BUS_STAGES: MBIST_BUS_STAGES,
      PUF_REPEAT: PUF_REPEAT,
      NUM_CORES: NUM_CORES,
      MEM_ADDR_BITS: MEM_ADDR_BITS
  };

  logic [  NUM_CHAINS-1:0] block_chain_in;
  logic [  NUM_CHAINS-1:0] core_chain_out;
  logic [NUM_CHANNELS-1:0] block_scan_out;
  logic [ 4*NUM_CORES-1:0] block_clock_enable;
  logic                    core_quiesce_ack;
  mbist_cmd_t              mbist_cmd;
  mbist_ret_t [NUM_MEMS-1:0] mbist_ret;
  logic                    mbist_chain_ret;

  // the synthesized netlist is built at the default point and takes no parameter
  bfs_top #(
`ifndef TB_GATE_LEVEL
      .CFG(TB_CFG)
`endif
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .alarm_o           (alarm_o),
      .irq_o             (irq_o),
      .tck               (tck),
      .tms               (tms),
      .tdi               (tdi),
      .trst_n            (trst_n),
      .tdo               (tdo),
      .tdo_oe            (tdo_oe),
      .scan_in           (scan_in[NUM_CHANNELS-1:0]),
      .scan_out          (block_scan_out),
      .scan_strobe       (scan_strobe),
      .chain_in          (block_chain_in),
      .chain_out         (core_chain_out),
      .core_scan_enable  (core_scan_enable),
      .core_clock_enable (block_clock_enable),
      .quiesce_req       (quiesce_req),
      .quiesce_ack       (quiesce_ack),
      .wsp_wrstn         (wsp_wrstn),
      .wsp_select_wir    (wsp_select_wir),
      .wsp_shift         (wsp_shift),
      .wsp_capture       (wsp_capture),
      .wsp_update        (wsp_update),
      .wsp_si            (wsp_si),
      .wsp_so            (wsp_so),
      .core_wrap_flush   (core_wrap_flush),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .otp_req_valid     (otp_req_valid),
      .otp_req_ready     (otp_req_ready),
      .otp_req_write     (otp_req_write),
      .otp_req_addr      (otp_req_addr),
      .otp_req_wdata     (otp_req_wdata),
      .otp_rsp_valid     (otp_rsp_valid),
      .otp_rsp_rdata     (otp_rsp_rdata),
      .otp_rsp_error     (otp_rsp_error),
      .entropy_valid     (entropy_valid),
      .entropy_ready     (entropy_ready),
      .entropy_data      (entropy_data),
      .puf_req_valid     (puf_req_valid),
      .puf_req_ready     (puf_req_ready),
      .puf_req_addr      (puf_req_addr),
      .puf_rsp_valid     (puf_rsp_valid),
      .puf_rsp_data      (puf_rsp_data),
      .device_key_o      (device_key_o),
      .device_key_valid_o(device_key_valid_o),
      .mbist_cmd         (mbist_cmd),
      .mbist_ret         (mbist_ret),
      .mbist_chain_ret   (mbist_chain_ret)
  );

  // Collar 0 belongs to core 0 of the complex. Its command bus, fail return and repair chain
  // pass no wrapper, so boot repair and a committed repair hold in every wrapper instruction.
  tb_memories #(
      .CFG        (TB_CFG),
      .MEM_WIDTH  (MEM_WIDTH),
      .MEM_COL_MUX(MEM_COL_MUX)
  ) memories (
      .clk              (clk),
      .rst_n            (rst_n),
      .mbist_cmd        (mbist_cmd),
      .mbist_ret        (mbist_ret),
      .mbist_chain_ret  (mbist_chain_ret),
      .func_mem         (func_mem),
      .func_en          (func_en),
      .func_write       (func_write),
      .func_addr        (func_addr),
      .func_wdata       (func_wdata),
      .func_rdata       (func_rdata),
      .fault_mem        (fault_mem),
      .fault_write      (fault_write),
      .fault_clear      (fault_clear),
      .fault_index      (fault_index),
      .fault            (fault_word),
      .repair_view      (repair_view),
      .read_before_write(read_before_write)
  );

  assign mbist_bus = 64'(mbist_cmd);

  tb_core_complex #(
      .CFG              (TB_CFG),
      .CORE_CHAIN_LENGTH(CORE_CHAIN_LENGTH)
  ) complex (
      .clk              (clk),
      .core_rst_n       (core_rst_n),
      .chain_in         (block_chain_in),
      .chain_out        (core_chain_out),
      .core_scan_enable (core_scan_enable),
      .core_clock_enable(block_clock_enable),
      .quiesce_req      (quiesce_req),
      .quiesce_ack      (core_quiesce_ack),
      .wsp_wrstn        (wsp_wrstn),
      .wsp_select_wir   (wsp_select_wir),
      .wsp_shift        (wsp_shift),
      .wsp_capture      (wsp_capture),
      .wsp_update       (wsp_update),
      .wsp_si           (wsp_si),
      .wsp_so           (wsp_so),
      .core_wrap_flush  (core_wrap_flush),
      .mission_valid    (mission_valid),
      .mission_ready    (mission_ready),
      .mission_data     (mission_data),
      .secret_load      (secret_load),
      .secret_data      (secret_data),
      .result_valid     (mission_result_valid),
      .result           (mission_result),
      .stuck_mask       (stuck_mask[NUM_CHAINS-1:0]),
      .stuck_value      (stuck_value[NUM_CHAINS-1:0]),
      .wrap_reset_stuck (wrap_reset_stuck),
      .wsp_so_stuck     (wsp_so_stuck),
      .wrap_update_stuck(wrap_update_stuck),
      .wrap_skip        (wrap_skip),
      .ic_fault_kind    (ic_fault_kind),
      .ic_fault_link    (ic_fault_link),
      .ic_fault_wire    (ic_fault_wire),
      .ic_fault_wire2   (ic_fault_wire2),
      .ic_fault_value   (ic_fault_value)
  );

  // the testbench can withhold the acknowledge to reach the quiesce limit
  assign quiesce_ack = core_quiesce_ack && !quiesce_ack_block;

  assign chain_in = CHAIN_PORT'(block_chain_in);
  assign chain_out = CHAIN_PORT'(core_chain_out);
  assign scan_out = CHANNEL_PORT'(block_scan_out);
  assign core_clock_enable = ENABLE_PORT'(block_clock_enable);

  assign point_num_chains = NUM_CHAINS;
  assign point_num_channels = NUM_CHANNELS;
  assign point_max_chain_len = MAX_CHAIN_LEN;
  assign point_rs_t = RS_T;
  assign point_shift_div = SHIFT_DIV;
  assign point_grant_idle_log2 = GRANT_IDLE_LOG2;
  assign point_core_chain_length = CORE_CHAIN_LENGTH;
  assign point_num_mems = NUM_MEMS;
  assign point_spare_rows = SPARE_ROWS;
  assign point_mbist_bus_stages = MBIST_BUS_STAGES;
  assign point_mem_addr_bits = MEM_ADDR_BITS;
  assign point_mem_width = MEM_WIDTH;
  assign point_mem_col_mux = MEM_COL_MUX;
  assign point_puf_repeat = PUF_REPEAT;
  assign point_num_cores = NUM_CORES;

endmodule
