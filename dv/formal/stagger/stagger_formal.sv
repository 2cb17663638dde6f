// The scan port at a small size: 16 chains on 2 channels, chains of up to 3 cells, four cores
// of four groups and a shift divider of 4. The active configuration is constant, and its
// weights and budget are free inputs that pass the budget check for every seed the controller
// offers (LBIST task) or for the flush (FLUSH task). REACH covers the cases that make the
// properties meaningful.

module bfs_stagger_formal
  import bfs_pkg::*;
#(
    localparam cfg_t CFG = '{
        NUM_CHAINS: 16,
        NUM_CHANNELS: 2,
        MAX_CHAIN_LEN: 3,
        RS_T: CFG_DEFAULT.RS_T,
        CAPTURE_GROUPS: 4,
        LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
        FLUSH_VERIFY: 1,
        GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
        SHIFT_DIV: 4,
        ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
        LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
        POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
        NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
        SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
        MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
        PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
        NUM_CORES: 4,
        MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS
    },
    localparam int unsigned CONTROL_BITS = butterfly_bits(CFG),
    localparam int unsigned CORES = CFG.NUM_CORES,
    localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS,
    localparam int unsigned EDGES = CFG.SHIFT_DIV
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input scan_ctrl_t                             scan_ctrl_i,
    // the fields of the active configuration that the scan port reads in these tasks
    input core_weights_t                          weights_i,
    input logic          [      BUDGET_WIDTH-1:0] budget_i,
    input core_slots_t                            slots_i,
    input logic                                   stagger_i,
    input logic          [                   1:0] chain_length_i,
    input logic          [                   1:0] dead_cycles_i,
    input logic          [                   1:0] group_gap_i,
    input lbist_ctrl_t                            lbist_ctrl_i,
    input logic          [    CFG.NUM_CHAINS-1:0] lbist_chains_i,
    input logic                                   tick_allow_i,
    input logic                                   key_tick_valid_i,
    input logic          [2*CFG.NUM_CHANNELS-1:0] key_tick_bits_i,
    input logic          [      CONTROL_BITS-1:0] control_i,
    input logic                                   control_ready_i,
    input logic          [  CFG.NUM_CHANNELS-1:0] scan_in_i,
    input logic          [    CFG.NUM_CHAINS-1:0] chain_out_i
);

  scan_cfg_t active_i;
  scan_stat_t scan_stat;
  lbist_tick_t lbist_tick;
  logic [CFG.NUM_CHAINS-1:0] check_vector;
  logic [CFG.NUM_CHAINS-1:0] fold_chains;
  logic key_tick_take;
  logic control_advance;
  logic [CFG.NUM_CHANNELS-1:0] scan_out;
  logic scan_strobe;
  logic [CFG.NUM_CHAINS-1:0] chain_in;
  logic core_scan_enable;
  logic [GROUPS*CORES-1:0] core_clock_enable;

  bfs_scan_port #(
      .CFG(CFG)
  ) u_scan_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .scan_ctrl_i        (scan_ctrl_i),
      .active_i           (active_i),
      .scan_stat_o        (scan_stat),
      .check_vector_o     (check_vector),
      .tick_allow_i       (tick_allow_i),
      .lbist_ctrl_i       (lbist_ctrl_i),
      .lbist_tick_o       (lbist_tick),
      .lbist_chains_i     (lbist_chains_i),
      .fold_chains_o      (fold_chains),
      .key_tick_valid_i   (key_tick_valid_i),
      .key_tick_bits_i    (key_tick_bits_i),
      .key_tick_take_o    (key_tick_take),
      .control_i          (control_i),
      .control_ready_i    (control_ready_i),
      .control_advance_o  (control_advance),
      .scan_in_i          (scan_in_i),
      .scan_out_o         (scan_out),
      .scan_strobe_o      (scan_strobe),
      .chain_in_o         (chain_in),
      .chain_out_i        (chain_out_i),
      .core_scan_enable_o (core_scan_enable),
      .core_clock_enable_o(core_clock_enable)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // edge of each core and the load of a set of cores
  function automatic logic [EDGE_SLOT_WIDTH-1:0] edge_of(int unsigned k);
    return core_edge(CFG, active_i.slots[k]);
  endfunction

  function automatic logic [BUDGET_WIDTH-1:0] load_of(logic [CORES-1:0] cores);
    logic [BUDGET_WIDTH-1:0] load;
    load = '0;
    for (int unsigned k = 0; k < CORES; k++) begin
      if (cores[k]) load = load + BUDGET_WIDTH'(active_i.weights[k]);
    end
    return load;
  endfunction

  // the check of the specification: the largest edge sum with stagger, else the sum
  function automatic logic peak_within_budget(logic [CORES-1:0] cores, logic stagger);
    logic ok;
    logic [CORES-1:0] on_edge;
    ok = load_of(cores) <= active_i.budget;
    if (stagger) begin
      ok = 1'b1;
      for (int unsigned e = 0; e < EDGES; e++) begin
        for (int unsigned k = 0; k < CORES; k++) on_edge[k] = cores[k] && edge_of(k) == 3'(e);
        if (load_of(on_edge) > active_i.budget) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic [CORES-1:0] cores_on;

  always_comb begin
    for (int unsigned k = 0; k < CORES; k++) cores_on[k] = |core_clock_enable[k*GROUPS+:GROUPS];
  end

  // The active configuration is committed before the patterns and stays. L is at most
  // MAX_CHAIN_LEN, and D and G are short to keep the proof small.
  localparam int unsigned SETTINGS_WIDTH = $bits(
      {weights_i, budget_i, slots_i, stagger_i, chain_length_i, dead_cycles_i, group_gap_i}
  );

  logic [SETTINGS_WIDTH-1:0] settings_q;

  always_ff @(posedge clk) begin
    settings_q <= {
      weights_i, budget_i, slots_i, stagger_i, chain_length_i, dead_cycles_i, group_gap_i
    };
  end

  always_comb begin
    active_i = '0;
    active_i.mode = MODE_LBIST;
    active_i.stagger = stagger_i;
    active_i.flush_stagger = stagger_i;
    active_i.slots = slots_i;
    active_i.weights = weights_i;
    active_i.budget = budget_i;
    active_i.chain_length = $bits(active_i.chain_length)'(chain_length_i);
    active_i.dead_cycles = $bits(active_i.dead_cycles)'(dead_cycles_i);
    active_i.group_gap = $bits(active_i.group_gap)'(group_gap_i);
  end

  always_comb begin
    if (initialized) begin
      assume (settings_q == {weights_i, budget_i, slots_i, stagger_i, chain_length_i, dead_cycles_i,
                             group_gap_i});
    end
    assume (chain_length_i <= 2'(CFG.MAX_CHAIN_LEN));
    assume (dead_cycles_i < 2'd3 && group_gap_i < 2'd3);
    for (int unsigned k = CORES; k < MAX_CORES; k++) begin
      assume (weights_i[k] == '0 && slots_i[k] == '0);
    end
  end

  // history of the fold ticks and the flush pulses, index i is i cycles back
  logic [EDGES:1] folds_q;
  logic [EDGES:1] pulses_q;
  logic [CORES-1:0] shift_cores_q;
  logic stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      folds_q <= '0;
      pulses_q <= '0;
      shift_cores_q <= '0;
      stop_q <= 1'b0;
    end else begin
      folds_q <= {folds_q[EDGES-1:1], lbist_tick.shift};
      pulses_q <= {pulses_q[EDGES-1:1], scan_ctrl_i.flush_shift && scan_ctrl_i.stagger};
      shift_cores_q <= core_scan_enable ? cores_on : '0;
      stop_q <= scan_ctrl_i.stop;
    end
  end

  logic [EDGES-1:0] folds;
  assign folds = {folds_q[EDGES-1:1], lbist_tick.shift};

`ifdef FLUSH_TASK
  // Flushes as the transition sequencer gives them: no pattern, a staggered pulse every
  // SHIFT_DIV cycles or more, the decision of a flush kept until its last core has shifted,
  // and the slots of the active configuration.
  logic stagger_q;
  logic plain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) plain_q <= 1'b0;
    else plain_q <= scan_ctrl_i.flush_shift && !scan_ctrl_i.stagger;
  end

  always_ff @(posedge clk) begin
    stagger_q <= scan_ctrl_i.stagger;
  end

  always_comb begin
    if (rst_n) begin
      assume (scan_ctrl_i.mode == MODE_COMPRESSED && !scan_ctrl_i.run && !scan_ctrl_i.stop &&
              !scan_ctrl_i.open && scan_ctrl_i.scan_enable);
      assume (!(scan_ctrl_i.flush_shift && scan_ctrl_i.stagger) || pulses_q[EDGES-1:1] == '0);
      if (initialized && pulses_q != '0) assume (scan_ctrl_i.stagger == stagger_q);
      assume (scan_ctrl_i.slots == active_i.slots);
      if (scan_ctrl_i.flush_shift) assume (peak_within_budget({CORES{1'b1}}, scan_ctrl_i.stagger));
    end
  end

  // a core shifts in a flush one cycle after a plain pulse, or on its own edge after the pin
  // cycle of a staggered pulse
  stagger_flush_edge_a :
  assert property (@(posedge clk) !rst_n || (cores_on & ~({CORES{plain_q}} |{pulses_q[edge_of(
      3
  )+1], pulses_q[edge_of(
      2
  )+1], pulses_q[edge_of(
      1
  )+1], pulses_q[edge_of(
      0
  )+1]})) == '0);

  flush_budget_a :
  assert property (@(posedge clk) !rst_n || load_of(cores_on) <= active_i.budget);

  // no pattern runs in a flush, which makes the properties above inductive
  flush_idle_a :
  assert property (@(posedge clk) !rst_n || (scan_stat.idle && !scan_strobe));
`else
  // LBIST patterns. The seed the controller offers at each pattern start passes the budget
  // check, and so do its copies in pin time, which the enables at the pins belong to.
  logic [CORES-1:0] seed_cores_q[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < 4; i++) seed_cores_q[i] <= '0;
    end else begin
      if (lbist_tick.start) seed_cores_q[0] <= lbist_ctrl_i.cores[CORES-1:0];
      for (int unsigned i = 1; i < 4; i++) seed_cores_q[i] <= seed_cores_q[i-1];
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (scan_ctrl_i.mode == MODE_LBIST && !scan_ctrl_i.open && !scan_ctrl_i.flush_shift &&
              !scan_ctrl_i.flush_check && !scan_ctrl_i.hold && scan_ctrl_i.scan_enable);
      if (lbist_tick.start)
        assume (peak_within_budget(lbist_ctrl_i.cores[CORES-1:0], active_i.stagger));
    end
    for (int unsigned i = 0; i < 4; i++)
    assume (peak_within_budget(seed_cores_q[i], active_i.stagger));
  end

  // a shifting core's enables stand on its edge of a tick: the fold of the tick came e(k)
  // cycles after the shift's pin cycle, so the tick's pin cycle was e(k) cycles before it
  stagger_edge_a :
  assert property (@(posedge clk) !rst_n || stop_q ||
                   (shift_cores_q & ~(active_i.stagger ?
                        {folds[edge_of(
      3
  )], folds[edge_of(
      2
  )], folds[edge_of(
      1
  )], folds[edge_of(
      0
  )]} : {CORES{folds[0]}})) == '0);

  // only the cores of the seed are clocked, and with stagger only those of one edge or one
  // core in the capture
  logic [CORES-1:0] same_edge;

  always_comb begin
    for (int unsigned k = 0; k < CORES; k++) begin
      same_edge[k] = 1'b1;
      for (int unsigned m = 0; m < CORES; m++) begin
        if (cores_on[k] && cores_on[m] && edge_of(k) != edge_of(m)) begin
          same_edge[k] = 1'b0;
        end
      end
    end
  end

  seed_cores_a :
  assert property (@(posedge clk) !rst_n || (cores_on & ~seed_cores_q[3]) == '0);

  one_edge_a :
  assert property (@(posedge clk) !rst_n || !active_i.stagger ||
                   (same_edge == '1 && (core_scan_enable || (cores_on & (cores_on - 1'b1)) == '0)));

  // with the two above, the load of an edge is a part of the seed's peak
  budget_a :
  assert property (@(posedge clk) !rst_n || load_of(cores_on) <= active_i.budget);
`endif

`ifdef REACH
  logic [CORES-1:0] serial_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) serial_seen_q <= '0;
    else if (!core_scan_enable) serial_seen_q <= serial_seen_q | cores_on;
  end

  always_ff @(posedge clk) begin
    if (rst_n && initialized) begin
`ifdef FLUSH_TASK
      cover (scan_ctrl_i.stagger && edge_of(3) == 3'd3 && cores_on == 4'b1000);
      cover (scan_ctrl_i.stagger && edge_of(
          0
      ) == 3'd0 && edge_of(
          1
      ) == 3'd0 && cores_on == 4'b0011);
`else
      cover (active_i.stagger && core_scan_enable && edge_of(3) == 3'd3 && cores_on == 4'b1000);
      cover (active_i.stagger && !core_scan_enable && serial_seen_q == 4'b0111 &&
             cores_on == 4'b0100 && core_clock_enable[11]);
      cover (!active_i.stagger && !core_scan_enable && cores_on == 4'b1011);
`endif
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{scan_stat, check_vector, fold_chains, key_tick_take, control_advance,
                            scan_out, scan_strobe, chain_in, lbist_tick};

endmodule
