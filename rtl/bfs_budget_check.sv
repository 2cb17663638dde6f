module bfs_budget_check
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 start_i,
    // the locked bank, stable from the cycle after start_i until the commit
    input  logic          [LBIST_SEEDS_WIDTH-1:0]                seeds_i,
    input  logic          [  CFG.LBIST_SEEDS-1:0][MAX_CORES-1:0] skip_i,
    input  logic                                                 stagger_i,
    input  core_slots_t                                          slots_i,
    input  core_weights_t                                        weights_i,
    input  logic          [     BUDGET_WIDTH-1:0]                budget_i,
    output logic                                                 done_o,
    output logic                                                 ok_o
);

  localparam int unsigned SEEDS = CFG.LBIST_SEEDS;
  localparam int unsigned SLOT_VALUES = 1 << EDGE_SLOT_WIDTH;
  localparam int unsigned EDGES = CFG.SHIFT_DIV < SLOT_VALUES ? CFG.SHIFT_DIV : SLOT_VALUES;
  localparam int unsigned PAIR_WIDTH = WEIGHT_WIDTH + 1;
  localparam int unsigned QUAD_WIDTH = WEIGHT_WIDTH + 2;
  localparam int unsigned SUM_WIDTH = WEIGHT_WIDTH + 3;
  localparam logic [MAX_CORES-1:0] CORE_MASK = MAX_CORES'((1 << CFG.NUM_CORES) - 1);

  typedef logic [MAX_CORES-1:0][WEIGHT_WIDTH-1:0] operands_t;

  // eight weights in three balanced adder levels
  function automatic logic [SUM_WIDTH-1:0] tree_sum(operands_t operands);
    logic [MAX_CORES/2-1:0][PAIR_WIDTH-1:0] pair;
    logic [MAX_CORES/4-1:0][QUAD_WIDTH-1:0] quad;
    for (int unsigned p = 0; p < MAX_CORES / 2; p++) begin
      pair[p] = PAIR_WIDTH'(operands[2*p]) + PAIR_WIDTH'(operands[2*p+1]);
    end
    for (int unsigned q = 0; q < MAX_CORES / 4; q++) begin
      quad[q] = QUAD_WIDTH'(pair[2*q]) + QUAD_WIDTH'(pair[2*q+1]);
    end
    return SUM_WIDTH'(quad[0]) + SUM_WIDTH'(quad[1]);
  endfunction

  // issue, one item per cycle: seeds 0 to S - 1, then the flush over every core
  logic running_q;
  logic [LBIST_SEEDS_WIDTH-1:0] index_q;
  logic [LBIST_SEEDS_WIDTH-1:0] last_index;
  logic issue_flush;
  logic [MAX_CORES-1:0] issue_cores;

  // seeds beyond the table are not checked; the seed-table check refuses such an S
  assign last_index  = seeds_i > LBIST_SEEDS_WIDTH'(SEEDS) ? LBIST_SEEDS_WIDTH'(SEEDS) : seeds_i;
  assign issue_flush = index_q == last_index;

  always_comb begin
    issue_cores = CORE_MASK;
    for (int unsigned i = 0; i < SEEDS; i++) begin
      if (!issue_flush && index_q == LBIST_SEEDS_WIDTH'(i)) issue_cores = ~skip_i[i] & CORE_MASK;
    end
  end

  // stage registers
  logic item_valid_q;
  logic item_flush_q;
  logic [MAX_CORES-1:0] item_cores_q;
  logic sum_valid_q;
  logic sum_flush_q;
  logic sum_empty_q;
  logic [EDGES-1:0][SUM_WIDTH-1:0] edge_sum_q;
  logic [SUM_WIDTH-1:0] total_q;
  logic done_q;
  logic ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      index_q <= '0;
      item_valid_q <= 1'b0;
      item_flush_q <= 1'b0;
      item_cores_q <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      index_q <= '0;
      item_valid_q <= 1'b0;
    end else begin
      item_valid_q <= running_q;
      item_flush_q <= issue_flush;
      item_cores_q <= issue_cores;
      if (running_q) begin
        index_q <= index_q + 1'b1;
        if (issue_flush) running_q <= 1'b0;
      end
    end
  end

  // edge loads of the item's cores
  operands_t [EDGES-1:0] edge_operands;
  operands_t total_operands;

  always_comb begin
    for (int unsigned e = 0; e < EDGES; e++) begin
      for (int unsigned k = 0; k < MAX_CORES; k++) begin
        edge_operands[e][k] = item_cores_q[k] && core_edge(CFG, slots_i[k]) == EDGE_SLOT_WIDTH'(e) ?
            weights_i[k] : '0;
      end
    end
    for (int unsigned k = 0; k < MAX_CORES; k++) begin
      total_operands[k] = item_cores_q[k] ? weights_i[k] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_flush_q <= 1'b0;
      sum_empty_q <= 1'b0;
      edge_sum_q  <= '0;
      total_q     <= '0;
    end else begin
      sum_valid_q <= item_valid_q && !start_i;
      sum_flush_q <= item_flush_q;
      sum_empty_q <= item_cores_q == '0;
      for (int unsigned e = 0; e < EDGES; e++) edge_sum_q[e] <= tree_sum(edge_operands[e]);
      total_q <= tree_sum(total_operands);
    end
  end

  // peak against the budget; the flush staggers by the rule of its bank
  logic edges_fit;
  logic staggered;
  logic item_ok;

  always_comb begin
    edges_fit = 1'b1;
    for (int unsigned e = 0; e < EDGES; e++) begin
      if (edge_sum_q[e] > budget_i) edges_fit = 1'b0;
    end
    staggered = stagger_i || (sum_flush_q && budget_i < total_q);
    item_ok   = (staggered ? edges_fit : total_q <= budget_i) && (sum_flush_q || !sum_empty_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      ok_q   <= 1'b0;
    end else if (start_i) begin
      done_q <= 1'b0;
      ok_q   <= 1'b1;
    end else if (sum_valid_q) begin
      ok_q <= ok_q && item_ok;
      if (sum_flush_q) done_q <= 1'b1;
    end
  end

  assign done_o = done_q;
  assign ok_o   = ok_q && done_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    assert (SUM_WIDTH >= BUDGET_WIDTH && MAX_CORES == 8)
    else $fatal(1, "the adder tree sums eight weights into the budget's width");
  end

  // final within S + 4 cycles of the start
  logic [LBIST_SEEDS_WIDTH+2:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= '0;
    else if (start_i) age_q <= '0;
    else if (!done_q && age_q != '1) age_q <= age_q + 1'b1;
  end

  done_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      done_q
  ) |-> 32'(age_q) <= 32'(last_index) + 3);

  busy_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q || item_valid_q || sum_valid_q |-> 32'(age_q) <= 32'(last_index) + 2);

  done_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_q && !start_i |=> done_q && $stable(
      ok_q
  ));

  cp_refused_by_seed :
  cover property (@(posedge clk) disable iff (!rst_n)
      sum_valid_q && !sum_flush_q && !item_ok && !sum_empty_q);

  cp_refused_by_flush :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid_q && sum_flush_q && !item_ok);

  cp_refused_empty_seed :
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid_q && !sum_flush_q && sum_empty_q);
`endif

endmodule
