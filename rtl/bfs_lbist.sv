module bfs_lbist
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type ctrl_t = bfs_pkg::scan_ctrl_t,
    parameter type tick_t = bfs_pkg::lbist_tick_t
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  ctrl_t                                                       scan_ctrl_i,
    // active configuration
    input  logic          [LBIST_SEEDS_WIDTH-1:0]                       seeds_i,
    input  logic          [  CFG.LBIST_SEEDS-1:0][      PRPG_WIDTH-1:0] seed_i,
    input  logic          [  CFG.LBIST_SEEDS-1:0][SEED_COUNT_WIDTH-1:0] count_i,
    input  logic          [  CFG.LBIST_SEEDS-1:0][      MISR_WIDTH-1:0] signature_i,
    input  logic          [   CFG.NUM_CHAINS-1:0]                       mask_i,
    input  logic          [  CFG.LBIST_SEEDS-1:0][       MAX_CORES-1:0] skip_i,
    // scan path
    output lbist_ctrl_t                                                 pattern_o,
    input  tick_t                                                       tick_i,
    output logic          [   CFG.NUM_CHAINS-1:0]                       chains_o,
    input  logic          [   CFG.NUM_CHAINS-1:0]                       fold_i,
    // results
    input  logic                                                        table_refused_i,
    input  logic                                                        budget_refused_i,
    output logic                                                        done_o,
    output lbist_status_t                                               status_o
);

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned SEEDS = CFG.LBIST_SEEDS;
  localparam logic [MAX_CORES-1:0] CONFIGURED_CORES = MAX_CORES'((1 << CORES) - 1);
  localparam int unsigned INDEX_WIDTH = $bits(status_o.first_fail);
  localparam int unsigned COMPARE_SLICES = 8;
  localparam int unsigned SLICE_WIDTH = MISR_WIDTH / COMPARE_SLICES;
  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(SEEDS - 1);

  // core k owns chains k x NUM_CHAINS / NUM_CORES upward
  function automatic int unsigned chain_owner(int unsigned chain);
    int unsigned owner;
    owner = 0;
    for (int unsigned k = 1; k < CORES; k++) begin
      if (k * NUM_CHAINS / CORES <= chain) owner = k;
    end
    return owner;
  endfunction

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SELECT,
    ST_LOAD,
    ST_RUN,
    ST_UNLOAD,
    ST_COMPARE,
    ST_CHECK,
    ST_DONE
  } state_e;

  state_e state_q, state_d;
  logic [INDEX_WIDTH-1:0] index_q;
  logic last_q;
  logic [PRPG_WIDTH-1:0] seed_q;
  logic [MAX_CORES-1:0] cores_q;
  logic [SEED_COUNT_WIDTH-1:0] remaining_q;
  logic unload_next_q;
  logic [MISR_WIDTH-1:0] expected_q;
  logic [COMPARE_SLICES-1:0] mismatch_q;
  logic failed_q;
  logic [INDEX_WIDTH-1:0] first_fail_q;
  lbist_status_t status_q;
  logic [NUM_CHAINS-1:0] chains_q;

  logic active;
  logic mismatch;
  logic [MISR_WIDTH-1:0] signature;
  logic [NUM_CHAINS-1:0] prpg_chains;
  logic [NUM_CHAINS-1:0] core_chains;

  // a run lives while the session runs patterns in LBIST
  assign active   = scan_ctrl_i.run && !scan_ctrl_i.stop && (scan_ctrl_i.mode == MODE_LBIST);
  assign mismatch = |mismatch_q;

  // seed sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: if (active) state_d = ST_SELECT;
      ST_SELECT: state_d = ST_LOAD;
      ST_LOAD: state_d = ST_RUN;
      ST_RUN: if (tick_i.start && unload_next_q) state_d = ST_UNLOAD;
      ST_UNLOAD: if (tick_i.seed_end) state_d = ST_COMPARE;
      ST_COMPARE: state_d = ST_CHECK;
      ST_CHECK: state_d = last_q ? ST_DONE : ST_SELECT;
      ST_DONE: ;
      // every encoding of state_q is a listed state
      // verilator coverage_off
      default: state_d = ST_IDLE;
      // verilator coverage_on
    endcase
    if (!active && state_q != ST_DONE) state_d = ST_IDLE;
    if (state_q == ST_DONE && !scan_ctrl_i.run) state_d = ST_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      index_q <= '0;
      last_q <= 1'b0;
      seed_q <= '0;
      cores_q <= '0;
      expected_q <= '0;
      remaining_q <= '0;
      unload_next_q <= 1'b0;
      mismatch_q <= '0;
      failed_q <= 1'b0;
      first_fail_q <= '0;
    end else begin
      state_q <= state_d;

      if (state_q == ST_IDLE) begin
        index_q  <= '0;
        failed_q <= 1'b0;
      end

      // one seed's entries, registered ahead of its load
      if (state_q == ST_SELECT) begin
        seed_q <= seed_i[index_q];
        cores_q <= ~skip_i[index_q] & CONFIGURED_CORES;
        expected_q <= signature_i[index_q];
        remaining_q <= count_i[index_q];
        last_q <= (index_q == LAST_INDEX) || (LBIST_SEEDS_WIDTH'(index_q) + 1'b1 >= seeds_i);
      end

      if (state_q == ST_LOAD) unload_next_q <= (remaining_q == '0);

      if (state_q == ST_RUN && tick_i.start && !unload_next_q) begin
        remaining_q   <= remaining_q - 1'b1;
        unload_next_q <= (remaining_q == SEED_COUNT_WIDTH'(1));
      end

      // signature compare, reduced over two cycles
      if (state_q == ST_COMPARE) begin
        for (int unsigned slice = 0; slice < COMPARE_SLICES; slice++) begin
          mismatch_q[slice] <= |(signature[slice*SLICE_WIDTH+:SLICE_WIDTH] ^
                                 expected_q[slice*SLICE_WIDTH+:SLICE_WIDTH]);
        end
      end

      if (state_q == ST_CHECK) begin
        index_q <= index_q + 1'b1;
        if (mismatch && !failed_q) begin
          failed_q <= 1'b1;
          first_fail_q <= index_q;
        end
      end
    end
  end

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      if (table_refused_i) status_q.config_error <= 1'b1;
      if (budget_refused_i) begin
        status_q.config_error <= 1'b1;
        status_q.budget_error <= 1'b1;
      end

      // the cores of every failing seed, final at done
      if (state_q == ST_CHECK && mismatch) status_q.fail_cores <= status_q.fail_cores | cores_q;

      if (state_q == ST_IDLE && active) begin
        status_q <= '{running: 1'b1, default: '0};
      end else if (state_q == ST_CHECK && last_q) begin
        status_q.running <= 1'b0;
        status_q.done <= 1'b1;
        status_q.pass <= !(mismatch || failed_q);
        status_q.first_fail <= failed_q ? first_fail_q : (mismatch ? index_q : '0);
      end else if (state_d == ST_IDLE) begin
        status_q.running <= 1'b0;
      end
    end
  end

  // generator and compactor
  bfs_prpg #(
      .CFG(CFG)
  ) u_prpg (
      .clk     (clk),
      .rst_n   (rst_n),
      .load_i  (state_q == ST_LOAD),
      .seed_i  (seed_q),
      .step_i  (tick_i.shift && !tick_i.unload && state_q != ST_LOAD),
      .chains_o(prpg_chains)
  );

  bfs_misr #(
      .CFG(CFG)
  ) u_misr (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (state_q == ST_LOAD),
      .step_i     (tick_i.shift),
      .chains_i   (fold_i & ~mask_i & core_chains),
      .signature_o(signature)
  );

  // the phase shifter output is registered once before the chain mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chains_q <= '0;
    end else begin
      chains_q <= prpg_chains;
    end
  end

  // the chains of the cores left out of the seed leave the fold
  for (genvar j = 0; j < NUM_CHAINS; j++) begin : g_core_chain
    assign core_chains[j] = cores_q[chain_owner(j)];
  end

  assign chains_o = chains_q;
  assign pattern_o.go = (state_q == ST_RUN);
  assign pattern_o.unload = unload_next_q;
  assign pattern_o.cores = cores_q;
  assign done_o = (state_q == ST_DONE);
  assign status_o = status_q;

  logic unused_ctrl;
  assign unused_ctrl = ^scan_ctrl_i;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (SEEDS >= 1 && SEEDS <= (1 << INDEX_WIDTH))
    else $fatal(1, "LBIST_SEEDS must fit the first-fail field");
    assert (MISR_WIDTH == PRPG_WIDTH && MISR_WIDTH % COMPARE_SLICES == 0)
    else $fatal(1, "signature and seed widths must match the compare slices");
  end

  start_on_go_a :
  assert property (@(posedge clk) disable iff (!rst_n) tick_i.start && active |-> pattern_o.go);

  count_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_RUN && tick_i.start && !unload_next_q |-> remaining_q != '0);

  seed_end_in_unload_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_i.seed_end && active |-> state_q == ST_UNLOAD);

  no_shift_between_seeds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {ST_SELECT, ST_LOAD, ST_COMPARE, ST_CHECK} |-> !tick_i.shift);

  index_in_table_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_SELECT |-> LBIST_SEEDS_WIDTH'(index_q) < seeds_i);

  running_not_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(status_q.running && status_q.done));

  // the cores of a seed hold from its first pattern through its unload, within the configuration
  seed_cores_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {ST_RUN, ST_UNLOAD} |-> $stable(
      cores_q
  ) && (cores_q & ~CONFIGURED_CORES) == '0);

  fail_cores_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (status_q.fail_cores & ~CONFIGURED_CORES) == '0 && (status_q.pass -> status_q.fail_cores == '0));

  // named for the abort cover points of the top level
  logic in_seed_compare;

  assign in_seed_compare = state_q inside {ST_COMPARE, ST_CHECK};
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
