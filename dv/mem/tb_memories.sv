module tb_memories
  import bfs_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter logic [MAX_MEMS-1:0][6:0] MEM_WIDTH = {
      7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd16, 7'd64, 7'd32
    },
    parameter logic [MAX_MEMS-1:0][3:0] MEM_COL_MUX = {
      4'd4, 4'd4, 4'd4, 4'd4, 4'd8, 4'd4, 4'd4, 4'd8
    },
    localparam int unsigned NUM_MEMS = CFG.NUM_MEMS
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // bus of the block
    input  mbist_cmd_t                                  mbist_cmd,
    output mbist_ret_t  [      NUM_MEMS-1:0]            mbist_ret,
    output logic                                        mbist_chain_ret,
    // functional port shared by every memory
    input  logic        [               2:0]            func_mem,
    input  logic                                        func_en,
    input  logic                                        func_write,
    // each memory takes the address bits of its own depth
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [MEM_ADDR_WIDTH-1:0]            func_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [              63:0]            func_wdata,
    output logic        [              63:0]            func_rdata,
    // fault programming
    input  logic        [               2:0]            fault_mem,
    input  logic                                        fault_write,
    input  logic                                        fault_clear,
    input  logic        [               2:0]            fault_index,
    input  sram_fault_t                                 fault,
    // checkers
    output logic        [      MAX_MEMS-1:0][1:0][15:0] repair_view,
    output logic        [              31:0]            read_before_write
);

  localparam int unsigned STAGES = CFG.MBIST_BUS_STAGES;
  localparam int unsigned SPARES = CFG.SPARE_ROWS;

  typedef struct packed {
    mbist_ret_t [NUM_MEMS-1:0] ret;
    logic chain;
  } return_t;

  mbist_cmd_t [STAGES:0] cmd_stage;
  return_t [STAGES:0] return_stage;
  mbist_cmd_t collar_cmd;
  logic [NUM_MEMS:0] chain;
  logic [NUM_MEMS-1:0][63:0] func_rdata_of;
  logic [2:0] read_mem_q;
  logic [NUM_MEMS-1:0][31:0] unwritten_reads;
  logic [31:0] unwritten_total;
  logic [31:0] read_before_write_q;

  // command stages towards the collars
  assign cmd_stage[0] = mbist_cmd;

  for (genvar s = 0; s < STAGES; s++) begin : g_cmd_stage
    bfs_mbist_stage #(
        .data_t(mbist_cmd_t)
    ) u_stage (
        .clk(clk),
        .rst_n(rst_n),
        .data_i(cmd_stage[s]),
        .data_o(cmd_stage[s+1])
    );
  end

  assign collar_cmd = cmd_stage[STAGES];
  assign chain[0]   = collar_cmd.chain_si;

  // collars and memories
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int unsigned DEPTH = 1 << int'(CFG.MEM_ADDR_BITS[m]);
    localparam int unsigned ADDR_BITS = int'(CFG.MEM_ADDR_BITS[m]);
    localparam int unsigned WIDTH = int'(MEM_WIDTH[m]);
    localparam int unsigned COL_MUX = int'(MEM_COL_MUX[m]);

    logic mem_en;
    logic mem_write;
    logic [ADDR_BITS-1:0] mem_addr;
    logic [WIDTH-1:0] mem_wdata;
    logic [WIDTH-1:0] mem_rdata;
    logic [WIDTH-1:0] func_rdata_word;
    repair_entry_t [SPARES-1:0] repair;

    bfs_mbist_collar #(
        .CFG(CFG),
        .INDEX(m),
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .COL_MUX(COL_MUX)
    ) u_collar (
        .clk(clk),
        .rst_n(rst_n),
        .cmd_i(collar_cmd),
        .ret_o(return_stage[0].ret[m]),
        .chain_i(chain[m]),
        .chain_o(chain[m+1]),
        .func_en_i(func_en && func_mem == 3'(m)),
        .func_write_i(func_write),
        .func_addr_i(func_addr[ADDR_BITS-1:0]),
        .func_wdata_i(func_wdata[WIDTH-1:0]),
        .func_rdata_o(func_rdata_word),
        .mem_en_o(mem_en),
        .mem_write_o(mem_write),
        .mem_addr_o(mem_addr),
        .mem_wdata_o(mem_wdata),
        .mem_rdata_i(mem_rdata),
        .repair_o(repair)
    );

    bfs_sram_model #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .COL_MUX(COL_MUX),
        .SPARE_ROWS(SPARES)
    ) u_sram (
        .clk(clk),
        .en(mem_en),
        .write(mem_write),
        .addr(mem_addr),
        .wdata(mem_wdata),
        .rdata(mem_rdata),
        .repair_i(repair),
        .fault_write(fault_write && fault_mem == 3'(m)),
        .fault_clear(fault_clear && fault_mem == 3'(m)),
        .fault_index(fault_index),
        .fault_i(fault)
    );

    if (WIDTH < 64) begin : g_narrow
      assign func_rdata_of[m] = {{(64 - WIDTH) {1'b0}}, func_rdata_word};
    end else begin : g_full
      assign func_rdata_of[m] = func_rdata_word;
    end

    for (genvar k = 0; k < 2; k++) begin : g_view
      if (k < SPARES) begin : g_entry
        assign repair_view[m][k] = repair[k];
      end else begin : g_none
        assign repair_view[m][k] = '0;
      end
    end

    // reads of addresses that this test select period has not written
    logic select_seen_q;
    int unsigned period_q;
    int unsigned written_period[DEPTH];
    logic unwritten_read;

    initial begin
      period_q = 1;
      for (int unsigned a = 0; a < DEPTH; a++) written_period[a] = 0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_seen_q <= 1'b0;
      end else begin
        select_seen_q <= collar_cmd.select[m];
      end
    end

    always @(posedge clk) begin
      if (collar_cmd.select[m] && !select_seen_q) period_q <= period_q + 1;
    end

    always @(posedge clk) begin
      if (select_seen_q && mem_en && mem_write) written_period[mem_addr] <= period_q;
    end

    assign unwritten_read = select_seen_q && mem_en && !mem_write && written_period[mem_addr] != period_q;
    assign unwritten_reads[m] = 32'(unwritten_read);

    // disable iff is not a synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    no_read_before_write_a :
    assert property (@(posedge clk) disable iff (!rst_n) !unwritten_read);
    /* verilator lint_on SYNCASYNCNET */
  end

  for (genvar m = NUM_MEMS; m < MAX_MEMS; m++) begin : g_absent
    assign repair_view[m] = '0;
  end

  assign return_stage[0].chain = chain[NUM_MEMS];

  // return stages towards the block
  for (genvar s = 0; s < STAGES; s++) begin : g_return_stage
    bfs_mbist_stage #(
        .data_t(return_t)
    ) u_stage (
        .clk(clk),
        .rst_n(rst_n),
        .data_i(return_stage[s]),
        .data_o(return_stage[s+1])
    );
  end

  assign mbist_ret = return_stage[STAGES].ret;
  assign mbist_chain_ret = return_stage[STAGES].chain;

  // functional read data of the memory read last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_mem_q <= '0;
    end else if (func_en && !func_write) begin
      read_mem_q <= func_mem;
    end
  end

  assign func_rdata = int'(read_mem_q) < NUM_MEMS ? func_rdata_of[read_mem_q] : '0;

  always_comb begin
    unwritten_total = '0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) unwritten_total += unwritten_reads[m];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_before_write_q <= '0;
    end else begin
      read_before_write_q <= read_before_write_q + unwritten_total;
    end
  end

  assign read_before_write = read_before_write_q;

endmodule
