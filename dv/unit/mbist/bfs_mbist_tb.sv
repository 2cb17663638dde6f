module bfs_mbist_tb
  import bfs_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 4,
    parameter int unsigned BUS_STAGES = 1,
    parameter int unsigned SPARE_ROWS = 2,
    parameter logic [39:0] ADDR_BITS = 40'h0_0005_A14C,
    // 1: the collars, SRAM models and bus stages of the testbench memories, 0: the harness's returns
    parameter bit REAL_COLLARS = 1'b0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // scan control
    input  logic [                             2:0] mode_i,
    input  logic                                    run_i,
    input  logic                                    stop_i,
    // active configuration
    input  logic [                            31:0] mbist_word_i,
    input  logic [           MBIST_ELEMENTS*32-1:0] table_i,
    input  logic                                    table_refused_i,
    // results
    output logic                                    boundary_o,
    output logic                                    done_o,
    output logic                                    running_o,
    output logic                                    finished_o,
    output logic                                    pass_o,
    output logic                                    config_error_o,
    output logic [                  2*MAX_MEMS-1:0] outcome_o,
    output logic [      MBIST_FAIL_COUNT_WIDTH-1:0] fail_count_o,
    output logic [                             3:0] log_count_o,
    output logic [        MBIST_LOG_ENTRIES*64-1:0] log_o,
    // command bus
    output logic [                    MAX_MEMS-1:0] cmd_select_o,
    output logic [                             1:0] cmd_op_o,
    output logic [              MEM_ADDR_WIDTH-1:0] cmd_addr_o,
    output logic [                             1:0] cmd_background_o,
    output logic                                    cmd_invert_o,
    output logic [                             1:0] cmd_run_o,
    output logic [                             2:0] cmd_step_o,
    output logic [                    MAX_MEMS-1:0] cmd_step_mask_o,
    output logic [                             3:0] cmd_chain_o,
    // returns, one field vector each
    input  logic [                    NUM_MEMS-1:0] ret_fail_i,
    input  logic [                    NUM_MEMS-1:0] ret_multi_i,
    input  logic [NUM_MEMS*MEM_BIT_INDEX_WIDTH-1:0] ret_bit_index_i,
    input  logic [                    NUM_MEMS-1:0] ret_unrepairable_i,
    input  logic [                    NUM_MEMS-1:0] ret_spare_free_i,
    input  logic [                    NUM_MEMS-1:0] ret_pending_i,
    input  logic [                    NUM_MEMS-1:0] ret_verify_failed_i,
    // faults of the testbench memories
    input  logic [                             2:0] fault_mem_i,
    input  logic                                    fault_write_i,
    input  logic                                    fault_clear_i,
    input  logic [                             2:0] fault_index_i,
    input  logic [                             2:0] fault_kind_i,
    input  logic                                    fault_spare_i,
    input  logic [                            13:0] fault_row_i,
    input  logic [                             2:0] fault_column_i,
    input  logic [                             5:0] fault_bit_i,
    input  logic                                    fault_value_i,
    output logic [               MAX_MEMS*2*16-1:0] repair_view_o,
    output logic [                            31:0] read_before_write_o,
    // repair controller
    output logic                                    dirty_set_o,
    output logic                                    program_start_o,
    input  logic                                    program_done_i
);

  function automatic cfg_t make_cfg();
    cfg_t cfg;
    cfg = CFG_DEFAULT;
    cfg.NUM_MEMS = NUM_MEMS;
    cfg.MBIST_BUS_STAGES = BUS_STAGES;
    cfg.SPARE_ROWS = SPARE_ROWS;
    cfg.MEM_ADDR_BITS = ADDR_BITS;
    return cfg;
  endfunction

  localparam cfg_t CFG = make_cfg();
  // widths 32, 64, 16, 8 and column multiplexers 8, 4, 4, 8 for memories 0 to 3
  localparam logic [MAX_MEMS-1:0][6:0] MEM_WIDTH = {
    7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd16, 7'd64, 7'd32
  };
  localparam logic [MAX_MEMS-1:0][3:0] MEM_COL_MUX = {
    4'd4, 4'd4, 4'd4, 4'd4, 4'd8, 4'd4, 4'd4, 4'd8
  };

  scan_ctrl_t scan_ctrl;
  mbist_element_t [MBIST_ELEMENTS-1:0] elements;
  mbist_ret_t [NUM_MEMS-1:0] ret;
  mbist_ret_t [NUM_MEMS-1:0] ret_ports;
  mbist_ret_t [NUM_MEMS-1:0] ret_memories;
  tb_mem_pkg::sram_fault_t fault;
  mbist_status_t status;
  mbist_log_t [MBIST_LOG_ENTRIES-1:0] log;
  mbist_cmd_t cmd;

  always_comb begin
    scan_ctrl = '0;
    scan_ctrl.mode = mode_e'(mode_i);
    scan_ctrl.run = run_i;
    scan_ctrl.stop = stop_i;
    scan_ctrl.scan_enable = 1'b1;
    scan_ctrl.hold = 1'b1;
    for (int unsigned e = 0; e < MBIST_ELEMENTS; e++) elements[e] = table_i[32*e+:32];
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      ret_ports[m] = '0;
      ret_ports[m].fail = ret_fail_i[m];
      ret_ports[m].multi = ret_multi_i[m];
      ret_ports[m].bit_index = ret_bit_index_i[MEM_BIT_INDEX_WIDTH*m+:MEM_BIT_INDEX_WIDTH];
      ret_ports[m].unrepairable = ret_unrepairable_i[m];
      ret_ports[m].spare_free = ret_spare_free_i[m];
      ret_ports[m].pending = ret_pending_i[m];
      ret_ports[m].verify_failed = ret_verify_failed_i[m];
    end
    ret = REAL_COLLARS ? ret_memories : ret_ports;

    fault = '0;
    fault.kind = tb_mem_pkg::fault_kind_e'(fault_kind_i);
    fault.spare = fault_spare_i;
    fault.row = fault_row_i;
    fault.column = fault_column_i;
    fault.bit_index = fault_bit_i;
    fault.value = fault_value_i;
  end

  if (REAL_COLLARS) begin : g_memories
    tb_memories #(
        .CFG(CFG),
        .MEM_WIDTH(MEM_WIDTH),
        .MEM_COL_MUX(MEM_COL_MUX)
    ) u_memories (
        .clk(clk),
        .rst_n(rst_n),
        .mbist_cmd(cmd),
        .mbist_ret(ret_memories),
        .mbist_chain_ret(),
        .func_mem('0),
        .func_en(1'b0),
        .func_write(1'b0),
        .func_addr('0),
        .func_wdata('0),
        .func_rdata(),
        .fault_mem(fault_mem_i),
        .fault_write(fault_write_i),
        .fault_clear(fault_clear_i),
        .fault_index(fault_index_i),
        .fault(fault),
        .repair_view(repair_view_o),
        .read_before_write(read_before_write_o)
    );
  end else begin : g_ports
    assign ret_memories = '0;
    assign repair_view_o = '0;
    assign read_before_write_o = '0;
  end

  bfs_mbist #(
      .CFG(CFG)
  ) u_mbist (
      .clk            (clk),
      .rst_n          (rst_n),
      .scan_ctrl_i    (scan_ctrl),
      .mbist_cfg_i    (mbist_cfg_t'(mbist_word_i)),
      .table_i        (elements),
      .table_refused_i(table_refused_i),
      .boundary_o     (boundary_o),
      .done_o         (done_o),
      .status_o       (status),
      .log_o          (log),
      .cmd_o          (cmd),
      .ret_i          (ret),
      .dirty_set_o    (dirty_set_o),
      .program_start_o(program_start_o),
      .program_done_i (program_done_i)
  );

  assign running_o = status.running;
  assign finished_o = status.done;
  assign pass_o = status.pass;
  assign config_error_o = status.config_error;
  assign outcome_o = status.outcome;
  assign fail_count_o = status.fail_count;
  assign log_count_o = status.log_count;
  assign log_o = log;

  assign cmd_select_o = cmd.select;
  assign cmd_op_o = cmd.op;
  assign cmd_addr_o = cmd.addr;
  assign cmd_background_o = cmd.background;
  assign cmd_invert_o = cmd.invert;
  assign cmd_run_o = cmd.run;
  assign cmd_step_o = cmd.step;
  assign cmd_step_mask_o = cmd.step_mask;
  assign cmd_chain_o = {cmd.chain_capture, cmd.chain_shift, cmd.chain_update, cmd.chain_si};

endmodule
