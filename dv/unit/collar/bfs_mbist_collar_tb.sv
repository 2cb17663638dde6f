module bfs_mbist_collar_tb
  import bfs_pkg::*;
  import tb_mem_pkg::*;
#(
`ifdef COLLAR_POINT_STAGED
    parameter int unsigned NUM_MEMS = 2,
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned BUS_STAGES = 2,
    parameter logic [MAX_MEMS-1:0][4:0] ADDR_BITS = {
      5'd6, 5'd6, 5'd6, 5'd6, 5'd6, 5'd6, 5'd6, 5'd8
    },
    parameter logic [MAX_MEMS-1:0][6:0] MEM_WIDTH = {
      7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd64, 7'd8
    },
    parameter logic [MAX_MEMS-1:0][3:0] MEM_COL_MUX = {
      4'd4, 4'd4, 4'd4, 4'd4, 4'd4, 4'd4, 4'd4, 4'd8
    }
`else
    parameter int unsigned NUM_MEMS = 4,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned BUS_STAGES = 0,
    parameter logic [MAX_MEMS-1:0][4:0] ADDR_BITS = {
      5'd6, 5'd6, 5'd6, 5'd6, 5'd7, 5'd8, 5'd9, 5'd8
    },
    parameter logic [MAX_MEMS-1:0][6:0] MEM_WIDTH = {
      7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd64, 7'd64, 7'd8
    },
    parameter logic [MAX_MEMS-1:0][3:0] MEM_COL_MUX = {
      4'd4, 4'd4, 4'd4, 4'd4, 4'd8, 4'd4, 4'd8, 4'd4
    }
`endif
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  mbist_cmd_t                                  mbist_cmd,
    output mbist_ret_t  [      NUM_MEMS-1:0]            mbist_ret,
    output logic                                        mbist_chain_ret,
    input  logic        [               2:0]            func_mem,
    input  logic                                        func_en,
    input  logic                                        func_write,
    input  logic        [MEM_ADDR_WIDTH-1:0]            func_addr,
    input  logic        [              63:0]            func_wdata,
    output logic        [              63:0]            func_rdata,
    input  logic        [               2:0]            fault_mem,
    input  logic                                        fault_write,
    input  logic                                        fault_clear,
    input  logic        [               2:0]            fault_index,
    input  sram_fault_t                                 fault,
    output logic        [      MAX_MEMS-1:0][1:0][15:0] repair_view,
    output logic        [              31:0]            read_before_write
);

  function automatic cfg_t make_cfg();
    cfg_t cfg;
    cfg = CFG_DEFAULT;
    cfg.NUM_MEMS = NUM_MEMS;
    cfg.SPARE_ROWS = SPARE_ROWS;
    cfg.MBIST_BUS_STAGES = BUS_STAGES;
    cfg.MEM_ADDR_BITS = ADDR_BITS;
    return cfg;
  endfunction

  localparam cfg_t CFG = make_cfg();

  tb_memories #(
      .CFG(CFG),
      .MEM_WIDTH(MEM_WIDTH),
      .MEM_COL_MUX(MEM_COL_MUX)
  ) u_memories (
      .clk(clk),
      .rst_n(rst_n),
      .mbist_cmd(mbist_cmd),
      .mbist_ret(mbist_ret),
      .mbist_chain_ret(mbist_chain_ret),
      .func_mem(func_mem),
      .func_en(func_en),
      .func_write(func_write),
      .func_addr(func_addr),
      .func_wdata(func_wdata),
      .func_rdata(func_rdata),
      .fault_mem(fault_mem),
      .fault_write(fault_write),
      .fault_clear(fault_clear),
      .fault_index(fault_index),
      .fault(fault),
      .repair_view(repair_view),
      .read_before_write(read_before_write)
  );

endmodule
