module bfs_mbist_collar
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned INDEX = 0,
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned COL_MUX = 8,
    parameter type cmd_t = bfs_pkg::mbist_cmd_t,
    parameter type ret_t = bfs_pkg::mbist_ret_t,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH),
    localparam int unsigned SPARES = CFG.SPARE_ROWS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // test bus, after the command stages
    // collar m decodes bit m of select and step_mask only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t                          cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ret_t                          ret_o,
    input  logic                          chain_i,
    output logic                          chain_o,
    // functional port
    input  logic                          func_en_i,
    input  logic                          func_write_i,
    input  logic          [ADDR_BITS-1:0] func_addr_i,
    input  logic          [    WIDTH-1:0] func_wdata_i,
    output logic          [    WIDTH-1:0] func_rdata_o,
    // memory
    output logic                          mem_en_o,
    output logic                          mem_write_o,
    output logic          [ADDR_BITS-1:0] mem_addr_o,
    output logic          [    WIDTH-1:0] mem_wdata_o,
    input  logic          [    WIDTH-1:0] mem_rdata_i,
    output repair_entry_t [   SPARES-1:0] repair_o
);

  localparam int unsigned COLUMN_BITS = $clog2(COL_MUX);
  localparam int unsigned ROW_BITS = ADDR_BITS - COLUMN_BITS;
  localparam int unsigned CHAIN_BITS = SPARES * REPAIR_ENTRY_WIDTH;
  localparam int unsigned LEAVES = 1 << $clog2(WIDTH);
  localparam int unsigned INDEX_BITS = MEM_BIT_INDEX_WIDTH;

  typedef logic [MEM_ROW_WIDTH-1:0] row_t;

  // test select and decode
  logic select_q;
  logic in_range;
  logic test_read;
  logic test_write;
  logic step_here;
  logic row_parity;
  logic column_parity;
  logic background_bit;
  logic pattern_bit;

  // read and compare
  logic read_q;
  logic read_expected_q;
  logic read_analysis_q;
  logic read_verify_q;
  row_t read_row_q;
  logic [WIDTH-1:0] difference;
  logic compare_any;
  logic compare_multi;
  logic [INDEX_BITS-1:0] compare_index;

  // fail stage
  logic fail_analysis_q;
  logic fail_verify_q;
  row_t fail_row_q;

  // lookup stage
  logic lookup_analysis_q;
  logic lookup_verify_q;
  row_t lookup_row_q;
  logic [SPARES-1:0] lookup_match_q;
  logic lookup_match_new_q;
  logic [SPARES-1:0] lookup_free_q;
  logic [SPARES-1:0] match;
  logic match_new;
  logic [SPARES-1:0] free_lowest;

  // allocate stage
  logic [SPARES-1:0] retire;
  logic [SPARES-1:0] allocate;
  logic need_spare;
  logic set_unrepairable;

  // analysis table and repair registers
  spare_state_e [SPARES-1:0] state_q;
  row_t [SPARES-1:0] row_q;
  spare_state_e [SPARES-1:0] state_after;
  row_t [SPARES-1:0] row_after;
  spare_state_e [SPARES-1:0] state_d;
  row_t [SPARES-1:0] row_d;
  repair_entry_t [SPARES-1:0] live_q;
  repair_entry_t [SPARES-1:0] live_d;
  repair_entry_t [SPARES-1:0] saved_q;
  repair_entry_t [SPARES-1:0] applied;
  logic [CHAIN_BITS-1:0] stage_q;
  logic unrepairable_q;
  logic verify_failed_q;
  logic [SPARES-1:0] entry_free;
  logic [SPARES-1:0] entry_new;
  ret_t ret_q;

  // test select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= 1'b0;
    end else begin
      select_q <= cmd_i.select[INDEX];
    end
  end

  // command decode
  if (ADDR_BITS < MEM_ADDR_WIDTH) begin : g_range
    assign in_range = cmd_i.addr[MEM_ADDR_WIDTH-1:ADDR_BITS] == '0;
  end else begin : g_full_range
    assign in_range = 1'b1;
  end

  assign test_read = select_q && in_range && cmd_i.op == MBIST_READ;
  assign test_write = select_q && in_range && cmd_i.op == MBIST_WRITE;
  assign step_here = cmd_i.step inside {STEP_LOAD, STEP_APPLY, STEP_COMMIT, STEP_REVERT}
      && cmd_i.step_mask[INDEX];

  // Every bit of a word lies in a column of the same parity as the word column, because
  // COL_MUX is even, so one bit of background serves the whole word.
  assign row_parity = cmd_i.addr[COLUMN_BITS];
  assign column_parity = cmd_i.addr[0];

  always_comb begin
    case (cmd_i.background)
      BG_CHECKER: background_bit = row_parity ^ column_parity;
      BG_ROW_STRIPE: background_bit = row_parity;
      BG_COLUMN_STRIPE: background_bit = column_parity;
      default: background_bit = 1'b0;
    endcase
  end

  assign pattern_bit = background_bit ^ cmd_i.invert;

  // memory inputs
  assign mem_en_o = select_q ? test_read || test_write : func_en_i;
  assign mem_write_o = select_q ? test_write : func_write_i;
  assign mem_addr_o = select_q ? cmd_i.addr[ADDR_BITS-1:0] : func_addr_i;
  assign mem_wdata_o = select_q ? {WIDTH{pattern_bit}} : func_wdata_i;
  assign func_rdata_o = mem_rdata_i;

  // read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      read_expected_q <= 1'b0;
      read_analysis_q <= 1'b0;
      read_verify_q <= 1'b0;
      read_row_q <= '0;
    end else begin
      read_q <= test_read;
      read_expected_q <= pattern_bit;
      read_analysis_q <= test_read && cmd_i.run == RUN_ANALYSIS;
      read_verify_q <= test_read && cmd_i.run == RUN_VERIFY;
      read_row_q <= row_t'(cmd_i.addr[ADDR_BITS-1:COLUMN_BITS]);
    end
  end

  // compare
  assign difference = read_q ? mem_rdata_i ^ {WIDTH{read_expected_q}} : '0;

  // lowest differing bit and a second one, as a balanced tree
  always_comb begin
    logic [LEAVES-1:0] any;
    logic [LEAVES-1:0] multi;
    logic [LEAVES-1:0][INDEX_BITS-1:0] position;

    any = '0;
    any[WIDTH-1:0] = difference;
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      multi[leaf] = 1'b0;
      position[leaf] = INDEX_BITS'(leaf);
    end

    for (int unsigned span = LEAVES / 2; span >= 1; span = span / 2) begin
      for (int unsigned node = 0; node < span; node++) begin
        multi[node] = multi[2*node] || multi[2*node+1] || (any[2*node] && any[2*node+1]);
        position[node] = any[2*node] ? position[2*node] : position[2*node+1];
        any[node] = any[2*node] || any[2*node+1];
      end
    end

    compare_any   = any[0];
    compare_multi = multi[0];
    compare_index = any[0] ? position[0] : '0;
  end

  // fail stage, beside the fail in the return register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_analysis_q <= 1'b0;
      fail_verify_q <= 1'b0;
      fail_row_q <= '0;
    end else begin
      fail_analysis_q <= compare_any && read_analysis_q && !step_here;
      fail_verify_q <= compare_any && read_verify_q && !step_here;
      fail_row_q <= read_row_q;
    end
  end

  // allocate stage, from the lookup registers
  assign retire = lookup_analysis_q && !lookup_match_new_q || lookup_verify_q ? lookup_match_q : '0;
  assign need_spare = lookup_analysis_q && !(|lookup_match_q && lookup_match_new_q);
  assign allocate = need_spare ? lookup_free_q : '0;
  assign set_unrepairable = need_spare && lookup_free_q == '0;

  always_comb begin
    state_after = state_q;
    row_after   = row_q;
    for (int unsigned k = 0; k < SPARES; k++) begin
      if (retire[k]) state_after[k] = SPARE_RETIRED;
      if (allocate[k]) begin
        state_after[k] = SPARE_NEW;
        row_after[k]   = lookup_row_q;
      end
    end
  end

  // lookup against the table as the allocate stage leaves it, so two fails in one row on
  // consecutive cycles meet one spare
  always_comb begin
    logic found;

    found = 1'b0;
    match_new = 1'b0;
    free_lowest = '0;
    for (int unsigned k = 0; k < SPARES; k++) begin
      match[k] = state_after[k] inside {SPARE_NEW, SPARE_COMMITTED} && row_after[k] == fail_row_q;
      if (match[k] && state_after[k] == SPARE_NEW) match_new = 1'b1;
      if (state_after[k] == SPARE_FREE && !found) begin
        free_lowest[k] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_analysis_q <= 1'b0;
      lookup_verify_q <= 1'b0;
      lookup_row_q <= '0;
      lookup_match_q <= '0;
      lookup_match_new_q <= 1'b0;
      lookup_free_q <= '0;
    end else begin
      lookup_analysis_q <= fail_analysis_q && !step_here;
      lookup_verify_q <= fail_verify_q && !step_here;
      lookup_row_q <= fail_row_q;
      lookup_match_q <= match;
      lookup_match_new_q <= match_new;
      lookup_free_q <= free_lowest;
    end
  end

  // table and live register under the steps
  function automatic spare_state_e state_of(logic valid, logic retired);
    return retired ? SPARE_RETIRED : valid ? SPARE_COMMITTED : SPARE_FREE;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < SPARES; k++) begin
      case (state_q[k])
        SPARE_NEW, SPARE_COMMITTED: applied[k] = '{valid: 1'b1, retired: 1'b0, row: row_q[k]};
        SPARE_RETIRED: applied[k] = '{valid: 1'b0, retired: 1'b1, row: row_q[k]};
        default: applied[k] = '0;
      endcase
    end
  end

  always_comb begin
    state_d = state_after;
    row_d   = row_after;
    live_d  = live_q;

    if (cmd_i.chain_update) live_d = stage_q;

    if (step_here) begin
      state_d = state_q;
      row_d   = row_q;
      for (int unsigned k = 0; k < SPARES; k++) begin
        if (cmd_i.step == STEP_LOAD) begin
          state_d[k] = state_of(live_q[k].valid, live_q[k].retired);
          row_d[k]   = live_q[k].row;
        end else if (cmd_i.step == STEP_APPLY) begin
          live_d[k] = applied[k];
        end else if (cmd_i.step == STEP_COMMIT) begin
          if (state_q[k] == SPARE_NEW) state_d[k] = SPARE_COMMITTED;
        end else begin
          live_d[k]  = saved_q[k];
          state_d[k] = state_of(saved_q[k].valid, saved_q[k].retired);
          row_d[k]   = saved_q[k].row;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: SPARE_FREE};
      row_q   <= '0;
      live_q  <= '0;
      saved_q <= '0;
    end else begin
      state_q <= state_d;
      row_q   <= row_d;
      live_q  <= live_d;
      if (step_here && cmd_i.step inside {STEP_LOAD, STEP_COMMIT}) saved_q <= live_q;
    end
  end

  // sticky results of the analysis
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrepairable_q  <= 1'b0;
      verify_failed_q <= 1'b0;
    end else if (step_here && cmd_i.step inside {STEP_LOAD, STEP_REVERT}) begin
      unrepairable_q  <= 1'b0;
      verify_failed_q <= 1'b0;
    end else if (step_here && cmd_i.step == STEP_APPLY) begin
      verify_failed_q <= 1'b0;
    end else if (!step_here) begin
      if (set_unrepairable) unrepairable_q <= 1'b1;
      if (lookup_verify_q) verify_failed_q <= 1'b1;
    end
  end

  // repair chain stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (cmd_i.chain_capture) begin
      stage_q <= live_q;
    end else if (cmd_i.chain_shift) begin
      stage_q <= {chain_i, stage_q[CHAIN_BITS-1:1]};
    end
  end

  assign chain_o  = stage_q[0];
  assign repair_o = live_q;

  // return, the fail one cycle after the read data and the status one cycle after the table
  always_comb begin
    for (int unsigned k = 0; k < SPARES; k++) begin
      entry_free[k] = state_q[k] == SPARE_FREE;
      entry_new[k]  = state_q[k] == SPARE_NEW;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_q <= '0;
    end else begin
      ret_q <= '0;
      ret_q.fail <= compare_any;
      ret_q.multi <= compare_multi;
      ret_q.bit_index <= compare_index;
      ret_q.unrepairable <= unrepairable_q;
      ret_q.spare_free <= |entry_free;
      ret_q.pending <= |entry_new;
      ret_q.verify_failed <= verify_failed_q;
    end
  end

  assign ret_o = ret_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (DEPTH == 1 << ADDR_BITS && ADDR_BITS >= 6 && ADDR_BITS <= MEM_ADDR_WIDTH)
    else $fatal(1, "DEPTH must be a power of two from 64 to 65,536 words");
    assert (ADDR_BITS == int'(CFG.MEM_ADDR_BITS[INDEX]))
    else $fatal(1, "DEPTH must match MEM_ADDR_BITS of the memory");
    assert (WIDTH >= 8 && WIDTH <= 64)
    else $fatal(1, "WIDTH must be 8 to 64 bits");
    assert (COL_MUX == 4 || COL_MUX == 8)
    else $fatal(1, "COL_MUX must be 4 or 8");
    assert (ROW_BITS <= MEM_ROW_WIDTH)
    else $fatal(1, "the physical row must fit the repair entry");
    assert (INDEX < CFG.NUM_MEMS && SPARES >= 1 && CFG.NUM_MEMS * SPARES <= 16)
    else $fatal(1, "INDEX, NUM_MEMS and SPARE_ROWS out of range");
  end

  // helpers of the assertions below, whose match arms run only when an assertion fails
  // verilator coverage_off
  function automatic logic rows_shared(spare_state_e [SPARES-1:0] state, row_t [SPARES-1:0] row);
    for (int unsigned i = 0; i < SPARES; i++) begin
      for (int unsigned j = i + 1; j < SPARES; j++) begin
        if (state[i] inside {SPARE_NEW, SPARE_COMMITTED} && state[j] inside {SPARE_NEW, SPARE_COMMITTED}
            && row[i] == row[j])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic live_shared(repair_entry_t [SPARES-1:0] entries);
    for (int unsigned i = 0; i < SPARES; i++) begin
      for (int unsigned j = i + 1; j < SPARES; j++) begin
        if (entries[i].valid && !entries[i].retired && entries[j].valid && !entries[j].retired
            && entries[i].row == entries[j].row)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction
  // verilator coverage_on

  logic reload;
  logic taken;
  logic new_on_row;
  logic [SPARES-1:0] retired_kept;
  logic [SPARES:0] allocations_q;

  assign reload = step_here && cmd_i.step inside {STEP_LOAD, STEP_REVERT};
  assign taken  = allocate != '0 && !step_here;

  always_comb begin
    new_on_row = 1'b0;
    for (int unsigned k = 0; k < SPARES; k++) begin
      if (state_q[k] == SPARE_NEW && row_q[k] == lookup_row_q) new_on_row = 1'b1;
      retired_kept[k] = state_q[k] != SPARE_RETIRED || state_d[k] == SPARE_RETIRED;
    end
  end

  // spares taken since the last load or revert
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) allocations_q <= '0;
    else if (reload) allocations_q <= '0;
    else if (taken) allocations_q <= allocations_q + 1'b1;
  end

  logic [SPARES-1:0] entry_retired;
  logic [SPARES-1:0] becomes_new;
  logic [SPARES-1:0] becomes_free;

  always_comb begin
    for (int unsigned k = 0; k < SPARES; k++) begin
      entry_retired[k] = state_q[k] == SPARE_RETIRED;
      becomes_new[k]   = state_d[k] == SPARE_NEW;
      becomes_free[k]  = state_d[k] == SPARE_FREE;
    end
  end

  command_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        cmd_i.select[INDEX],
        cmd_i.op,
        cmd_i.step,
        cmd_i.step_mask[INDEX],
        cmd_i.chain_capture,
        cmd_i.chain_shift,
        cmd_i.chain_update
      }
  ));

  one_entry_per_row_a :
  assert property (@(posedge clk) disable iff (!rst_n) !rows_shared(state_q, row_q));

  live_one_entry_per_row_a :
  assert property (@(posedge clk) disable iff (!rst_n) !live_shared(live_q));

  // a fail in a row that a new entry covers takes no spare, and an allocation takes one entry
  spare_once_per_row_a :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> $onehot(allocate) && !new_on_row);

  // only a load or a revert, which reset the table from the live register, ends a retirement
  retired_until_reload_a :
  assert property (@(posedge clk) disable iff (!rst_n) !reload |-> retired_kept == '1);

  allocations_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) allocations_q <= (SPARES + 1)'(SPARES));

  retired_never_new_a :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_retired & becomes_new) == '0);

  // an entry in use returns to free only at a load or a revert, so a round takes at most
  // SPARE_ROWS spares
  spares_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(step_here && cmd_i.step inside {STEP_LOAD, STEP_REVERT})
      |-> (~entry_free & becomes_free) == '0);

  live_only_at_update_apply_revert_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmd_i.chain_update || step_here && cmd_i.step inside {STEP_APPLY, STEP_REVERT})
      |-> live_d == live_q);

  cp_same_row_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) fail_analysis_q && |(allocate & match));

  cp_committed_retired :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_analysis_q && |lookup_match_q && !lookup_match_new_q);

  cp_step_drops_update :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_here && (fail_analysis_q || fail_verify_q || lookup_analysis_q || lookup_verify_q));

  cp_fail_single_bit :
  cover property (@(posedge clk) disable iff (!rst_n) compare_any && !compare_multi);

  cp_fail_multi_bit :
  cover property (@(posedge clk) disable iff (!rst_n) compare_multi);

  cp_new_spare_retired :
  cover property (@(posedge clk) disable iff (!rst_n) |(retire & entry_new));

  select_low_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !select_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
