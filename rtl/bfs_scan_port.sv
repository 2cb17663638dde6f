module bfs_scan_port #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT,
    parameter type ctrl_t = bfs_pkg::scan_ctrl_t,
    parameter type active_t = bfs_pkg::scan_cfg_t,
    parameter type lbist_t = bfs_pkg::lbist_ctrl_t,
    localparam int unsigned CONTROL_BITS = bfs_pkg::butterfly_bits(CFG),
    localparam int unsigned ENABLES = CFG.CAPTURE_GROUPS * CFG.NUM_CORES
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  ctrl_t                                         scan_ctrl_i,
    input  active_t                                       active_i,
    output bfs_pkg::scan_stat_t                           scan_stat_o,
    output logic                 [    CFG.NUM_CHAINS-1:0] check_vector_o,
    input  logic                                          tick_allow_i,
    // lbist chain source and fold tap
    input  lbist_t                                        lbist_ctrl_i,
    output bfs_pkg::lbist_tick_t                          lbist_tick_o,
    input  logic                 [    CFG.NUM_CHAINS-1:0] lbist_chains_i,
    output logic                 [    CFG.NUM_CHAINS-1:0] fold_chains_o,
    // keystream
    input  logic                                          key_tick_valid_i,
    input  logic                 [2*CFG.NUM_CHANNELS-1:0] key_tick_bits_i,
    output logic                                          key_tick_take_o,
    input  logic                 [      CONTROL_BITS-1:0] control_i,
    input  logic                                          control_ready_i,
    output logic                                          control_advance_o,
    // pins
    input  logic                 [  CFG.NUM_CHANNELS-1:0] scan_in_i,
    output logic                 [  CFG.NUM_CHANNELS-1:0] scan_out_o,
    output logic                                          scan_strobe_o,
    output logic                 [    CFG.NUM_CHAINS-1:0] chain_in_o,
    input  logic                 [    CFG.NUM_CHAINS-1:0] chain_out_i,
    output logic                                          core_scan_enable_o,
    output logic                 [           ENABLES-1:0] core_clock_enable_o
);

  import bfs_pkg::*;

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned NUM_CHANNELS = CFG.NUM_CHANNELS;
  localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS;
  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned EDGES = CFG.SHIFT_DIV;
  localparam int unsigned LAST_RANK = NUM_CHAINS - NUM_CHANNELS;

  // core k owns chains k x NUM_CHAINS / NUM_CORES upward
  function automatic int unsigned chain_owner(int unsigned chain);
    int unsigned owner;
    owner = 0;
    for (int unsigned k = 1; k < CORES; k++) begin
      if (k * NUM_CHAINS / CORES <= chain) owner = k;
    end
    return owner;
  endfunction

  // one tick as it moves from the sequencer towards the pins
  typedef struct packed {
    logic running;
    logic tick;
    logic shift;
    logic mask;
    logic fill;
    logic compressed;
    logic full;
    logic lbist;
    logic unload;
    logic seed_end;
    logic boundary;
    logic scan_enable;
    logic spread;
    logic [ENABLES-1:0] clock_enable;
    phase_e phase;
  } stage_t;

  // capture sequencer
  logic seq_tick;
  phase_e seq_phase;
  mode_e seq_mode;
  logic seq_running;
  logic seq_scan_enable;
  logic [ENABLES-1:0] seq_clock_enable;
  logic seq_spread;
  logic seq_boundary;
  logic seq_unload;
  logic seq_lbist_start;
  logic seq_seed_end;
  logic tick_allow;

  bfs_capture_seq #(
      .CFG     (CFG),
      .ctrl_t  (ctrl_t),
      .active_t(active_t)
  ) u_capture_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .scan_ctrl_i   (scan_ctrl_i),
      .active_i      (active_i),
      .tick_allow_i  (tick_allow),
      .lbist_i       (lbist_ctrl_i),
      .tick_o        (seq_tick),
      .phase_o       (seq_phase),
      .mode_o        (seq_mode),
      .running_o     (seq_running),
      .scan_enable_o (seq_scan_enable),
      .clock_enable_o(seq_clock_enable),
      .spread_o      (seq_spread),
      .boundary_o    (seq_boundary),
      .unload_o      (seq_unload),
      .lbist_start_o (seq_lbist_start),
      .seed_end_o    (seq_seed_end)
  );

  // keystream gate: a pin tick needs its keystream, and the first tick of a
  // compressed pattern its butterfly control
  logic pin_mode;
  logic pattern_start;
  logic mask_started_q;

  assign pin_mode = (seq_mode == MODE_COMPRESSED) || (seq_mode == MODE_FULL);
  assign pattern_start = (seq_mode == MODE_COMPRESSED) && (seq_phase == PHASE_MASK) &&
                         !mask_started_q;
  assign tick_allow = tick_allow_i && (!pin_mode || key_tick_valid_i) &&
                      (!pattern_start || control_ready_i);
  assign key_tick_take_o = seq_tick && pin_mode;
  assign control_advance_o = seq_tick && pattern_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_started_q <= 1'b0;
    end else if (seq_phase != PHASE_MASK) begin
      mask_started_q <= 1'b0;
    end else if (seq_tick) begin
      mask_started_q <= 1'b1;
    end
  end

  // tick pipeline, stage n is n cycles behind the sequencer and stage 3 is
  // the pin cycle
  stage_t stage0;
  stage_t stage1_q;
  stage_t stage2_q;
  stage_t stage3_q;
  stage_t stage4_q;

  always_comb begin
    stage0.running = seq_running;
    stage0.tick = seq_tick;
    stage0.shift = seq_tick && (seq_phase == PHASE_SHIFT);
    stage0.mask = seq_tick && (seq_phase == PHASE_MASK);
    stage0.fill = seq_tick && (seq_phase == PHASE_FILL);
    stage0.compressed = (seq_mode == MODE_COMPRESSED);
    stage0.full = (seq_mode == MODE_FULL);
    stage0.lbist = (seq_mode == MODE_LBIST);
    stage0.unload = seq_unload;
    stage0.seed_end = seq_seed_end;
    stage0.boundary = seq_boundary;
    stage0.scan_enable = seq_scan_enable;
    stage0.spread = seq_spread;
    stage0.clock_enable = seq_clock_enable;
    stage0.phase = seq_running ? seq_phase : PHASE_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      stage4_q <= '0;
    end else if (scan_ctrl_i.stop) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      stage4_q <= '0;
    end else begin
      stage1_q <= stage0;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
      stage4_q <= stage3_q;
    end
  end

  // boundary inputs
  logic [NUM_CHANNELS-1:0] scan_in_q;
  logic [NUM_CHANNELS-1:0] scan_in_plain;
  logic [  NUM_CHAINS-1:0] chain_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_in_q <= '0;
    end else if (!scan_ctrl_i.open) begin
      scan_in_q <= '0;
    end else if (scan_strobe_o) begin
      scan_in_q <= scan_in_plain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_out_q <= '0;
    end else begin
      chain_out_q <= chain_out_i;
    end
  end

  // decompressor and compactor
  logic [  NUM_CHAINS-1:0] ring_chains;
  logic [  NUM_CHAINS-1:0] permuted;
  logic [NUM_CHANNELS-1:0] compacted;

  bfs_decompressor #(
      .CFG(CFG)
  ) u_decompressor (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (stage4_q.mask && stage4_q.compressed),
      .step_i  ((stage4_q.fill || stage4_q.shift) && stage4_q.compressed),
      .inject_i(scan_in_q),
      .chains_o(ring_chains)
  );

  bfs_compactor #(
      .CFG(CFG)
  ) u_compactor (
      .clk         (clk),
      .rst_n       (rst_n),
      .mask_shift_i(stage4_q.mask && stage4_q.compressed),
      .mask_in_i   (scan_in_q),
      .chains_i    (chain_out_q),
      .channels_o  (compacted)
  );

  // the butterfly holds the one register between the ring and the chain mux,
  // so chain_in keeps its cycle relative to the strobe
  bfs_butterfly #(
      .CFG(CFG)
  ) u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .data_i   (ring_chains),
      .control_i(control_i),
      .data_o   (permuted)
  );

  // full-scan stitch
  logic [  NUM_CHAINS-1:0] stitch_in;
  logic [NUM_CHANNELS-1:0] stitch_out;

  assign stitch_in  = {chain_out_q[LAST_RANK-1:0], scan_in_q};
  assign stitch_out = chain_out_q[NUM_CHAINS-1:LAST_RANK];

  // chain inputs, held through a staggered tick for the cores on its later edges
  logic [NUM_CHAINS-1:0] chain_in_d;

  always_comb begin
    chain_in_d = '0;
    if (stage2_q.shift && !scan_ctrl_i.flush_shift) begin
      if (stage2_q.compressed) chain_in_d = permuted;
      else if (stage2_q.full) chain_in_d = stitch_in;
      else if (stage2_q.lbist && !stage2_q.unload) chain_in_d = lbist_chains_i;
    end else if (stage2_q.spread && !scan_ctrl_i.flush_shift) begin
      chain_in_d = chain_in_o;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_in_o <= '0;
    end else begin
      chain_in_o <= chain_in_d;
    end
  end

  // scan pins
  logic                    pin_tick;
  logic [NUM_CHANNELS-1:0] scan_out_d;
  logic [NUM_CHANNELS-1:0] plain_out;

  assign pin_tick = stage2_q.tick && (stage2_q.compressed || stage2_q.full) &&
                    scan_ctrl_i.open && !scan_ctrl_i.stop;

  assign plain_out = stage2_q.compressed ? compacted : stitch_out;

  bfs_scrambler #(
      .CFG(CFG)
  ) u_scrambler (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_i      (key_tick_take_o),
      .key_i       (key_tick_bits_i),
      .clear_i     (!scan_ctrl_i.open),
      .scan_in_i   (scan_in_i),
      .scan_in_o   (scan_in_plain),
      .out_enable_i(pin_tick && stage2_q.shift),
      .scan_out_i  (plain_out),
      .scan_out_o  (scan_out_d)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_out_o    <= '0;
      scan_strobe_o <= 1'b0;
    end else begin
      scan_out_o    <= scan_out_d;
      scan_strobe_o <= pin_tick;
    end
  end

  // In a staggered flush core k shifts e(k) cycles after the pulse. The edge
  // of every core is decoded into flops at the pulse, and the later edges fire
  // while the sequencer holds the chains between pulses.
  logic             flush_staggered;
  logic [EDGES-1:1] flush_line_q;
  logic [EDGES-1:1] flush_edge_q     [CORES];
  logic             flush_check_q;
  logic             flush_pending;
  logic [CORES-1:0] flush_late;
  logic [CORES-1:0] flush_fire;
  logic [CORES-1:0] flush_fire_check;

  assign flush_staggered = scan_ctrl_i.flush_shift && scan_ctrl_i.stagger;
  assign flush_pending   = (flush_line_q != '0) && !scan_ctrl_i.stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_line_q  <= '0;
      flush_check_q <= 1'b0;
      for (int unsigned k = 0; k < CORES; k++) flush_edge_q[k] <= '0;
    end else begin
      if (scan_ctrl_i.stop) begin
        flush_line_q <= '0;
      end else begin
        for (int unsigned e = EDGES - 1; e > 1; e--) flush_line_q[e] <= flush_line_q[e-1];
        flush_line_q[1] <= flush_staggered;
      end
      if (flush_staggered) begin
        flush_check_q <= scan_ctrl_i.flush_check;
        for (int unsigned k = 0; k < CORES; k++) begin
          for (int unsigned e = 1; e < EDGES; e++) begin
            flush_edge_q[k][e] <= (e < (1 << EDGE_SLOT_WIDTH)) &&
                (core_edge(CFG, scan_ctrl_i.slots[k]) == EDGE_SLOT_WIDTH'(e));
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CORES; k++) begin
      flush_late[k] = flush_pending && ((flush_edge_q[k] & flush_line_q) != '0);
      flush_fire[k] = flush_late[k] ||
          (flush_staggered && core_edge(CFG, scan_ctrl_i.slots[k]) == '0);
      flush_fire_check[k] = (flush_late[k] && flush_check_q) || (
          flush_staggered && core_edge(CFG, scan_ctrl_i.slots[k]) == '0 && scan_ctrl_i.flush_check);
    end
  end

  // core enables
  logic               mission;
  logic [ENABLES-1:0] clock_enable_d;
  logic               scan_enable_d;

  assign mission = (scan_ctrl_i.mode == MODE_MISSION || scan_ctrl_i.mode == MODE_LOCKED) &&
                   !scan_ctrl_i.scan_enable && !scan_ctrl_i.hold;

  always_comb begin
    clock_enable_d = '0;
    scan_enable_d  = scan_ctrl_i.scan_enable;
    if (stage2_q.running && !scan_ctrl_i.stop) scan_enable_d = stage2_q.scan_enable;

    if (scan_ctrl_i.flush_shift && !scan_ctrl_i.stagger) begin
      clock_enable_d = '1;
    end else if (flush_staggered || flush_pending) begin
      for (int unsigned k = 0; k < CORES; k++) begin
        clock_enable_d[k*GROUPS+:GROUPS] = {GROUPS{flush_fire[k]}};
      end
    end else if (scan_ctrl_i.stop || scan_ctrl_i.hold) begin
      clock_enable_d = '0;
    end else if (stage2_q.running) begin
      clock_enable_d = stage2_q.clock_enable;
    end else if (mission) begin
      clock_enable_d = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_scan_enable_o  <= 1'b0;
      core_clock_enable_o <= '0;
    end else begin
      core_scan_enable_o  <= scan_enable_d;
      core_clock_enable_o <= clock_enable_d;
    end
  end

  // flush check, aligned with the chain output of each core's flush shift as
  // it leaves the chain_out register
  logic [     CORES-1:0] check_pin_q;
  logic [     CORES-1:0] check_fold_q;
  logic [NUM_CHAINS-1:0] check_chains;
  logic [NUM_CHAINS-1:0] check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_pin_q  <= '0;
      check_fold_q <= '0;
      check_q      <= '0;
    end else begin
      check_pin_q <= flush_fire_check |
          {CORES{scan_ctrl_i.flush_shift && !scan_ctrl_i.stagger && scan_ctrl_i.flush_check}};
      check_fold_q <= check_pin_q;
      if (scan_ctrl_i.flush_clear) begin
        check_q <= '0;
      end else begin
        check_q <= check_q | (chain_out_q & check_chains);
      end
    end
  end

  for (genvar j = 0; j < NUM_CHAINS; j++) begin : g_check_chain
    assign check_chains[j] = check_fold_q[chain_owner(j)];
  end

  assign check_vector_o = check_q;

  // The lbist fold takes chain_out of the tick's pin cycle, one cycle after it,
  // because with stagger a core on a late edge of the previous tick shifts
  // up to the cycle before.
  assign lbist_tick_o.start = seq_lbist_start;
  assign lbist_tick_o.shift = stage4_q.shift && stage4_q.lbist;
  assign lbist_tick_o.unload = stage4_q.unload;
  assign lbist_tick_o.seed_end = stage4_q.seed_end;
  assign fold_chains_o = chain_out_q;

  // status at pin time
  assign scan_stat_o.at_boundary = stage3_q.boundary;
  assign scan_stat_o.idle = !(seq_running || stage1_q.running || stage2_q.running ||
                              stage3_q.running);
  assign scan_stat_o.phase = stage3_q.phase;

  logic unused_stage;
  assign unused_stage = ^{stage3_q, stage4_q.running, stage4_q.tick, stage4_q.boundary,
                          stage4_q.full, stage4_q.scan_enable, stage4_q.clock_enable,
                          stage4_q.phase, stage4_q.spread, stage1_q.mask, stage2_q.mask,
                          stage2_q.fill, stage2_q.boundary, stage2_q.phase, stage2_q.seed_end,
                          stage1_q.lbist, stage1_q.unload, stage1_q.seed_end, stage3_q.lbist};

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned SPACING_WIDTH = $clog2(CFG.SHIFT_DIV + 1);
  localparam int unsigned PULSE_WIDTH = 2;
  localparam logic [PULSE_WIDTH-1:0] PULSE_PAIR = 2'd2;

  logic [SPACING_WIDTH-1:0] since_strobe_q;
  logic [PULSE_WIDTH-1:0] pulses_q[ENABLES];
  logic capture_pins;

  // the sequencer's pattern settings, in pin time
  logic [CORES-1:0] pattern_cores_q[3];
  logic pattern_stagger_q[3];
  logic [CORES-1:0] pins_cores;
  logic pins_stagger;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < 3; i++) begin
        pattern_cores_q[i]   <= '0;
        pattern_stagger_q[i] <= 1'b0;
      end
    end else begin
      pattern_cores_q[0]   <= u_capture_seq.cores_q;
      pattern_stagger_q[0] <= u_capture_seq.stagger_q;
      for (int unsigned i = 1; i < 3; i++) begin
        pattern_cores_q[i]   <= pattern_cores_q[i-1];
        pattern_stagger_q[i] <= pattern_stagger_q[i-1];
      end
    end
  end

  assign pins_cores   = pattern_cores_q[2];
  assign pins_stagger = pattern_stagger_q[2];

  assign capture_pins = stage3_q.running && (stage3_q.phase == PHASE_CAPTURE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_strobe_q <= SPACING_WIDTH'(CFG.SHIFT_DIV);
    end else if (scan_strobe_o) begin
      since_strobe_q <= SPACING_WIDTH'(1);
    end else if (since_strobe_q != SPACING_WIDTH'(CFG.SHIFT_DIV)) begin
      since_strobe_q <= since_strobe_q + 1'b1;
    end
  end

  logic [ENABLES-1:0] pair_missed;
  logic [ENABLES-1:0] launch_now;

  for (genvar bit_index = 0; bit_index < ENABLES; bit_index++) begin : g_pulse_count
    localparam int unsigned CORE = bit_index / GROUPS;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pulses_q[bit_index] <= '0;
      end else if (!capture_pins || scan_stat_o.at_boundary) begin
        pulses_q[bit_index] <= '0;
      end else if (core_clock_enable_o[bit_index] && pulses_q[bit_index] != '1) begin
        pulses_q[bit_index] <= pulses_q[bit_index] + 1'b1;
      end
    end

    assign pair_missed[bit_index] = capture_pins && scan_stat_o.at_boundary &&
        (pulses_q[bit_index] + PULSE_WIDTH'(core_clock_enable_o[bit_index])) !=
        (pins_cores[CORE] ? PULSE_PAIR : '0);
    assign launch_now[bit_index] = capture_pins && core_clock_enable_o[bit_index] &&
        pulses_q[bit_index] == '0 && !scan_ctrl_i.stop;
  end

  // exactly one launch and one capture per group of every core of the pattern,
  // on consecutive cycles
  pulse_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) pair_missed == '0);

  launch_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_now != '0 |=> (core_clock_enable_o & $past(
      launch_now
  )) == $past(
      launch_now
  ));

  pins_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scan_strobe_o || scan_out_o != '0) |-> $past(
      scan_ctrl_i.open
  ));

  capture_scan_enable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_pins && core_clock_enable_o != '0 |-> !core_scan_enable_o);

  strobe_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_strobe_o |-> since_strobe_q >= SPACING_WIDTH'(CFG.SHIFT_DIV));

  stop_enables_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_i.stop && !scan_ctrl_i.flush_shift |=>
      core_clock_enable_o == '0 && !scan_strobe_o && scan_out_o == '0);

  flush_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_i.flush_shift && !scan_ctrl_i.stagger |=>
      chain_in_o == '0 && core_clock_enable_o == '1);

  staggered_flush_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_staggered || flush_pending |=> chain_in_o == '0);

  // the transition sequencer spaces staggered pulses by SHIFT_DIV
  logic [EDGES:1] flush_pulses_q;
  core_slots_t flush_slots_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pulses_q <= '0;
      flush_slots_q  <= '0;
    end else begin
      flush_pulses_q <= {flush_pulses_q[EDGES-1:1], flush_staggered};
      if (flush_staggered) flush_slots_q <= scan_ctrl_i.slots;
    end
  end

  staggered_flush_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_staggered |-> flush_pulses_q[EDGES-1:1] == '0);

  // per-core rules at the pins: the edges of a staggered tick and flush, chain_in
  // held through a staggered tick, no clock for a core left out of the pattern, and
  // no edge loaded above the peak that the budget check computes
  localparam int unsigned SLOT_EDGES = 1 << EDGE_SLOT_WIDTH;

  logic [EDGES-1:0] pin_ticks;
  logic [EDGES-1:1] pin_ticks_q;
  logic [SLOT_EDGES-1:0] pin_tick_edges;
  logic [SLOT_EDGES-1:0] flush_pulse_edges;
  logic [CORES-1:0] pins_core_enabled;
  logic [BUDGET_WIDTH-1:0] pins_load;
  logic [BUDGET_WIDTH-1:0] pattern_peak;
  logic [BUDGET_WIDTH-1:0] flush_peak;
  logic [BUDGET_WIDTH-1:0] pattern_edge_load[SLOT_EDGES];
  logic [BUDGET_WIDTH-1:0] flush_edge_load[SLOT_EDGES];
  logic [BUDGET_WIDTH-1:0] pattern_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_ticks_q <= '0;
    end else if (scan_ctrl_i.stop) begin
      pin_ticks_q <= '0;
    end else begin
      for (int unsigned e = EDGES - 1; e > 1; e--) pin_ticks_q[e] <= pin_ticks_q[e-1];
      pin_ticks_q[1] <= pin_ticks[0];
    end
  end

  assign pin_ticks = {pin_ticks_q, stage3_q.shift && stage3_q.lbist};

  // the tick and the flush pulse of each edge, counted back from this cycle
  always_comb begin
    pin_tick_edges = '0;
    flush_pulse_edges = '0;
    for (int unsigned e = 0; e < EDGES && e < SLOT_EDGES; e++) begin
      pin_tick_edges[e] = pin_ticks[e];
      flush_pulse_edges[e] = flush_pulses_q[e+1];
    end
  end

  always_comb begin
    pins_load = '0;
    pattern_total = '0;
    for (int unsigned e = 0; e < SLOT_EDGES; e++) begin
      pattern_edge_load[e] = '0;
      flush_edge_load[e]   = '0;
    end
    for (int unsigned k = 0; k < CORES; k++) begin
      pins_core_enabled[k] = |core_clock_enable_o[k*GROUPS+:GROUPS];
      if (pins_core_enabled[k]) pins_load = pins_load + BUDGET_WIDTH'(active_i.weights[k]);
      if (pins_cores[k]) begin
        pattern_total = pattern_total + BUDGET_WIDTH'(active_i.weights[k]);
        pattern_edge_load[core_edge(CFG, active_i.slots[k])] = pattern_edge_load[
            core_edge(CFG, active_i.slots[k])] + BUDGET_WIDTH'(active_i.weights[k]);
      end
      flush_edge_load[core_edge(CFG, flush_slots_q[k])] =
          flush_edge_load[core_edge(CFG, flush_slots_q[k])] + BUDGET_WIDTH'(active_i.weights[k]);
    end
    pattern_peak = pattern_total;
    flush_peak   = '0;
    if (pins_stagger) begin
      pattern_peak = '0;
      for (int unsigned e = 0; e < SLOT_EDGES; e++) begin
        if (pattern_edge_load[e] > pattern_peak) pattern_peak = pattern_edge_load[e];
      end
    end
    for (int unsigned e = 0; e < SLOT_EDGES; e++) begin
      if (flush_edge_load[e] > flush_peak) flush_peak = flush_edge_load[e];
    end
  end

  for (genvar k = 0; k < CORES; k++) begin : g_core_rules
    stagger_shift_edge_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        pins_stagger && core_scan_enable_o && pins_core_enabled[k] && stage3_q.running |->
        pin_tick_edges[core_edge(
        CFG, active_i.slots[k]
    )]);

    staggered_flush_edge_a :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        flush_staggered || flush_pending
    ) && pins_core_enabled[k] |-> flush_pulse_edges[core_edge(
        CFG, flush_slots_q[k]
    )]);
  end

  stagger_chain_in_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pins_stagger && pin_ticks[EDGES-1:1] != '0 |-> $stable(
      chain_in_o
  ));

  logic [CORES-1:0] pins_other_edges;

  always_comb begin
    pins_other_edges = '0;
    for (int unsigned k = 0; k < CORES; k++) begin
      for (int unsigned m = 0; m < CORES; m++) begin
        if (pins_core_enabled[k] && pins_core_enabled[m] && core_edge(
                CFG, active_i.slots[k]
            ) != core_edge(
                CFG, active_i.slots[m]
            )) begin
          pins_other_edges[k] = 1'b1;
        end
      end
    end
  end

  // with stagger the cores clocked together share an edge, and capture one at a time
  one_edge_pins_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pins_stagger && stage3_q.running && stage3_q.lbist |-> pins_other_edges == '0 &&
      (core_scan_enable_o || $onehot0(
      pins_core_enabled
  )));

  skipped_core_pins_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage3_q.running && stage3_q.lbist |-> (pins_core_enabled & ~pins_cores) == '0);

  load_within_peak_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage3_q.running && stage3_q.lbist |-> pins_load <= pattern_peak);

  flush_load_within_peak_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      flush_staggered || flush_pending
  ) |-> pins_load <= flush_peak);

  cp_staggered_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush_staggered && scan_ctrl_i.flush_check);

  cp_staggered_flush_late_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      flush_late != '0 && scan_ctrl_i.hold && flush_check_q);

  // every pin bit carries its keystream bit
  logic [2*NUM_CHANNELS-1:0] tick_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_key_q <= '0;
    end else if (key_tick_take_o) begin
      tick_key_q <= key_tick_bits_i;
    end
  end

  strobe_keyed_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_strobe_o |-> $past(key_tick_take_o, 3));

  keystream_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) key_tick_take_o |-> key_tick_valid_i);

  control_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) control_advance_o |-> control_ready_i);

  scrambled_out_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_strobe_o |-> scan_out_o == ($past(
      stage2_q.shift
  ) ? $past(
      plain_out
  ) ^ tick_key_q[2*NUM_CHANNELS-1:NUM_CHANNELS] : '0));

  scrambled_in_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_strobe_o && scan_ctrl_i.open |=> scan_in_q == ($past(
      scan_in_i
  ) ^ $past(
      tick_key_q[NUM_CHANNELS-1:0]
  )));

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scan_strobe_o, core_scan_enable_o, core_clock_enable_o}
  ));

  // withheld ticks
  logic tick_due;

  assign tick_due = seq_phase inside {PHASE_MASK, PHASE_FILL, PHASE_SHIFT} &&
      u_capture_seq.div_q == '0 && tick_allow_i && !scan_ctrl_i.stop;

  cp_keystream_stall_tick :
  cover property (@(posedge clk) disable iff (!rst_n)
      tick_due && pin_mode && !pattern_start && !key_tick_valid_i);

  cp_keystream_stall_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      tick_due && pattern_start && !(key_tick_valid_i && control_ready_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
