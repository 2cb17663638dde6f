module bfs_collar_formal (
    input logic                   clk,
    input logic                   rst_n,
    input bfs_pkg::mbist_cmd_t    cmd_i,
    input logic                   chain_i,
    input logic                   func_en_i,
    input logic                   func_write_i,
    input logic             [5:0] func_addr_i,
    input logic             [7:0] func_wdata_i,
    input logic             [7:0] mem_rdata_i
);

  import bfs_pkg::*;

  localparam cfg_t CFG = '{
      NUM_CHAINS: CFG_DEFAULT.NUM_CHAINS,
      NUM_CHANNELS: CFG_DEFAULT.NUM_CHANNELS,
      MAX_CHAIN_LEN: CFG_DEFAULT.MAX_CHAIN_LEN,
      RS_T: CFG_DEFAULT.RS_T,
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
  localparam int unsigned SPARES = CFG.SPARE_ROWS;

  repair_entry_t [SPARES-1:0] repair;
  mbist_ret_t ret;
  logic chain_o;
  logic mem_en;
  logic mem_write;
  logic [5:0] mem_addr;
  logic [7:0] mem_wdata;
  logic [7:0] func_rdata;

  bfs_mbist_collar #(
      .CFG    (CFG),
      .INDEX  (0),
      .DEPTH  (64),
      .WIDTH  (8),
      .COL_MUX(4)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_i       (cmd_i),
      .ret_o       (ret),
      .chain_i     (chain_i),
      .chain_o     (chain_o),
      .func_en_i   (func_en_i),
      .func_write_i(func_write_i),
      .func_addr_i (func_addr_i),
      .func_wdata_i(func_wdata_i),
      .func_rdata_o(func_rdata),
      .mem_en_o    (mem_en),
      .mem_write_o (mem_write),
      .mem_addr_o  (mem_addr),
      .mem_wdata_o (mem_wdata),
      .mem_rdata_i (mem_rdata_i),
      .repair_o    (repair)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  function automatic logic valid_state(spare_state_e state);
    return state == SPARE_NEW || state == SPARE_COMMITTED;
  endfunction

  function automatic logic live_shared(repair_entry_t [SPARES-1:0] entries);
    for (int unsigned i = 0; i < SPARES; i++) begin
      for (int unsigned j = i + 1; j < SPARES; j++) begin
        if (entries[i].valid && !entries[i].retired && entries[j].valid && !entries[j].retired &&
            entries[i].row == entries[j].row)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic table_shared(spare_state_e [SPARES-1:0] state,
                                        logic [SPARES-1:0][MEM_ROW_WIDTH-1:0] row);
    for (int unsigned i = 0; i < SPARES; i++) begin
      for (int unsigned j = i + 1; j < SPARES; j++) begin
        if (valid_state(state[i]) && valid_state(state[j]) && row[i] == row[j]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic one_hot(logic [SPARES-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  // the steps and the updates of the table and the live register
  logic step_here;
  logic reload;
  logic live_write;
  logic taken;
  logic new_on_row;
  logic [SPARES-1:0] retired_kept;

  assign step_here = u_dut.step_here;
  assign reload = step_here && cmd_i.step inside {STEP_LOAD, STEP_REVERT};
  assign live_write = cmd_i.chain_update || step_here && cmd_i.step inside {STEP_APPLY, STEP_REVERT};
  assign taken = u_dut.allocate != '0 && !step_here;

  always_comb begin
    new_on_row = 1'b0;
    for (int unsigned k = 0; k < SPARES; k++) begin
      if (u_dut.state_q[k] == SPARE_NEW && u_dut.row_q[k] == u_dut.lookup_row_q) new_on_row = 1'b1;
      retired_kept[k] = u_dut.state_q[k] != SPARE_RETIRED || u_dut.state_d[k] == SPARE_RETIRED;
    end
  end

  // a chain update that the step does not override leaves no two valid entries on one row
  always_comb begin
    if (initialized && rst_n && cmd_i.chain_update &&
        !(step_here && cmd_i.step inside {STEP_APPLY, STEP_REVERT})) begin
      assume (!live_shared(u_dut.stage_q));
    end
  end

  // spares taken since the last load or revert
  logic [2:0] allocations_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) allocations_q <= '0;
    else if (reload) allocations_q <= '0;
    else if (taken) allocations_q <= allocations_q + 1'b1;
  end

  one_entry_per_row_a :
  assert property (@(posedge clk) !rst_n || !table_shared(u_dut.state_q, u_dut.row_q));

  live_one_entry_per_row_a :
  assert property (@(posedge clk) !rst_n || !live_shared(u_dut.live_q));

  spare_once_per_row_a :
  assert property (@(posedge clk) !rst_n || !taken || (one_hot(u_dut.allocate) && !new_on_row));

  retired_until_reload_a :
  assert property (@(posedge clk) !rst_n || reload || retired_kept == '1);

  allocations_bounded_a :
  assert property (@(posedge clk) !rst_n || allocations_q <= 3'(SPARES));

  live_only_at_update_apply_revert_a :
  assert property (@(posedge clk) !rst_n || live_write || u_dut.live_d == u_dut.live_q);

  // helper invariants for the induction: the lookup registers hold the lookup of the table as
  // it is now, and every spare taken since the last load or revert is still in use
  logic [SPARES-1:0] free_now;
  logic [SPARES-1:0] match_now;
  logic [SPARES-1:0] lowest_free_now;
  logic [2:0] free_count;

  always_comb begin
    logic found;

    found = 1'b0;
    free_count = '0;
    for (int unsigned k = 0; k < SPARES; k++) begin
      free_now[k] = u_dut.state_q[k] == SPARE_FREE;
      match_now[k] = valid_state(u_dut.state_q[k]) && u_dut.row_q[k] == u_dut.lookup_row_q;
      lowest_free_now[k] = free_now[k] && !found;
      if (free_now[k]) found = 1'b1;
      free_count += 3'(free_now[k]);
    end
  end

  lookup_current_a :
  assert property (@(posedge clk) !rst_n || !(u_dut.lookup_analysis_q || u_dut.lookup_verify_q) ||
                   (u_dut.lookup_match_q == match_now && u_dut.lookup_free_q == lowest_free_now &&
                    u_dut.lookup_match_new_q == new_on_row));

  saved_one_entry_per_row_a :
  assert property (@(posedge clk) !rst_n || !live_shared(u_dut.saved_q));

  allocations_in_use_a :
  assert property (@(posedge clk) !rst_n || allocations_q + free_count <= 3'(SPARES));

`ifdef REACH
  // the checks above are not vacuous
  logic reload_seen_q;
  logic retired_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_seen_q  <= 1'b0;
      retired_seen_q <= 1'b0;
    end else begin
      if (u_dut.state_q != '0 && u_dut.state_q[0] == SPARE_RETIRED) retired_seen_q <= 1'b1;
      if (retired_seen_q && reload) reload_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && initialized) begin
      cover (u_dut.fail_analysis_q && |(u_dut.allocate & u_dut.match));
      cover (u_dut.lookup_analysis_q && |u_dut.lookup_match_q && !u_dut.lookup_match_new_q && taken);
      cover (allocations_q == 3'(SPARES) && u_dut.set_unrepairable);
      cover (reload_seen_q && u_dut.state_q[0] == SPARE_NEW);
      cover (cmd_i.chain_update && u_dut.live_d != u_dut.live_q && u_dut.live_q[1].valid);
      cover (step_here && cmd_i.step == STEP_APPLY && u_dut.live_d[0].retired && u_dut.live_d[1].valid);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{repair, ret, chain_o, mem_en, mem_write, mem_addr, mem_wdata, func_rdata};

endmodule
