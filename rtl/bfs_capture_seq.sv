module bfs_capture_seq #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT,
    parameter type ctrl_t = bfs_pkg::scan_ctrl_t,
    parameter type active_t = bfs_pkg::scan_cfg_t,
    parameter type lbist_t = bfs_pkg::lbist_ctrl_t,
    localparam int unsigned ENABLES = CFG.CAPTURE_GROUPS * CFG.NUM_CORES
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  ctrl_t                         scan_ctrl_i,
    input  active_t                       active_i,
    input  logic                          tick_allow_i,
    input  lbist_t                        lbist_i,
    output logic                          tick_o,
    output bfs_pkg::phase_e               phase_o,
    output bfs_pkg::mode_e                mode_o,
    output logic                          running_o,
    output logic                          scan_enable_o,
    output logic            [ENABLES-1:0] clock_enable_o,
    output logic                          spread_o,
    output logic                          boundary_o,
    output logic                          unload_o,
    output logic                          lbist_start_o,
    output logic                          seed_end_o
);

  import bfs_pkg::*;

  localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS;
  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned EDGES = CFG.SHIFT_DIV;
  localparam int unsigned SLOT_EDGES = 1 << EDGE_SLOT_WIDTH;
  localparam int unsigned GROUP_WIDTH = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam logic [GROUP_WIDTH-1:0] LAST_GROUP = GROUP_WIDTH'(GROUPS - 1);
  localparam int unsigned RATIO = chains_per_channel(CFG);
  localparam int unsigned RATIO_LOG2 = $clog2(RATIO);
  localparam int unsigned LENGTH_WIDTH = $bits(active_i.chain_length);
  localparam int unsigned SPAN_WIDTH = $bits(active_i.dead_cycles);
  localparam int unsigned TICK_WIDTH = LENGTH_WIDTH + RATIO_LOG2 + 1;
  localparam int unsigned DIV_WIDTH = $clog2(CFG.SHIFT_DIV);
  localparam logic [DIV_WIDTH-1:0] DIV_RELOAD = DIV_WIDTH'(CFG.SHIFT_DIV - 1);
  localparam logic [DIV_WIDTH-1:0] TAIL_END = DIV_WIDTH'(1);
  localparam logic [TICK_WIDTH-1:0] LAST_TICK = TICK_WIDTH'(1'b1);
  localparam logic [SPAN_WIDTH-1:0] LAST_SPAN = SPAN_WIDTH'(1'b1);

  // a full-scan tick reads the chain_out register two cycles after it is
  // issued, so the first tick after a capture pulse waits until the captured
  // bits have reached that register
  localparam logic [DIV_WIDTH-1:0] CAPTURE_SETTLE = DIV_WIDTH'(2);

  typedef enum logic [2:0] {
    STEP_LEAD,
    STEP_LAUNCH,
    STEP_CAPTURE,
    STEP_GAP,
    STEP_TRAIL
  } step_e;

  phase_e phase_q, phase_d;
  mode_e mode_q, mode_d;
  step_e step_q, step_d;
  logic [TICK_WIDTH-1:0] ticks_q, ticks_d;
  logic [SPAN_WIDTH-1:0] span_q, span_d;
  logic [GROUP_WIDTH-1:0] group_q, group_d;
  logic [DIV_WIDTH-1:0] div_q, div_d;
  logic run_q;
  logic unload_q, unload_d;
  logic stagger_q, stagger_d;
  logic tail_q, tail_d;
  logic [CORES-1:0] cores_q, cores_d;
  logic serial_q, serial_d;
  logic [CORES-1:0] current_q, current_d;
  logic [CORES-1:0] waiting_q, waiting_d;
  logic [EDGES-1:1] shift_line_q;
  logic [EDGES-1:0] edge_q[CORES];

  logic scan_mode;
  logic lbist_mode;
  logic start;
  logic next_pattern;
  logic enter_capture;
  logic tick;
  logic shift_tick;
  logic phase_done;
  logic last_pulse;
  logic capture_done;
  logic seed_end;
  logic pulse_step;
  logic [EDGES-1:0] shift_line;
  logic [CORES-1:0] first_core;
  logic [CORES-1:0] next_core;
  logic [CORES-1:0] shift_now;
  logic [TICK_WIDTH-1:0] shift_count;
  logic [TICK_WIDTH-1:0] fill_count;
  logic [TICK_WIDTH-1:0] mask_count;

  // phase lengths in ticks
  assign mask_count = TICK_WIDTH'(RATIO);
  assign fill_count = TICK_WIDTH'(active_i.fill);
  assign shift_count = (mode_q == MODE_FULL) ?
      (TICK_WIDTH'(active_i.chain_length) << RATIO_LOG2) :
      TICK_WIDTH'(active_i.chain_length);

  assign scan_mode = (scan_ctrl_i.mode == MODE_COMPRESSED) || (scan_ctrl_i.mode == MODE_FULL) ||
                     (scan_ctrl_i.mode == MODE_LBIST);
  assign lbist_mode = (scan_ctrl_i.mode == MODE_LBIST);

  // lbist patterns start only while the controller asks, also from idle
  // after the compare between seeds
  assign start = (phase_q == PHASE_IDLE) && scan_ctrl_i.run && scan_mode &&
                 (lbist_mode ? lbist_i.go : !run_q);

  // shift tick
  assign tick = (phase_q == PHASE_MASK || phase_q == PHASE_FILL || phase_q == PHASE_SHIFT) &&
                !tail_q && (div_q == '0) && tick_allow_i && !scan_ctrl_i.stop;
  assign shift_tick = tick && (phase_q == PHASE_SHIFT);
  assign phase_done = tick && (ticks_q == LAST_TICK);

  // the lowest core of a seed captures first
  assign next_core = waiting_q & (~waiting_q + 1'b1);

  // last cycle of the capture phase
  assign last_pulse = (step_q == STEP_CAPTURE) && (group_q == LAST_GROUP) &&
                      !(serial_q && waiting_q != '0);
  assign capture_done = (phase_q == PHASE_CAPTURE) &&
      ((last_pulse && (active_i.dead_cycles == '0)) ||
       ((step_q == STEP_TRAIL) && (span_q == LAST_SPAN)));

  assign next_pattern = start ||
      (capture_done && scan_ctrl_i.run && scan_mode && (!lbist_mode || lbist_i.go));

  // an unload ends without a capture, after its last tick or at once when L is zero
  assign seed_end = (phase_done && phase_q == PHASE_SHIFT && unload_q) ||
      (next_pattern && lbist_mode && lbist_i.unload && active_i.chain_length == '0);

  // sequencing
  always_comb begin
    phase_d = phase_q;
    mode_d = mode_q;
    step_d = step_q;
    ticks_d = ticks_q;
    span_d = span_q;
    group_d = group_q;
    div_d = div_q;
    unload_d = unload_q;
    stagger_d = stagger_q;
    tail_d = tail_q;
    cores_d = cores_q;
    serial_d = serial_q;
    current_d = current_q;
    waiting_d = waiting_q;

    if (tick) begin
      div_d = DIV_RELOAD;
    end else if (div_q != '0) begin
      div_d = div_q - 1'b1;
    end

    // a pattern enters at its first phase with a non-zero length; the cores
    // of the seed and the stagger bit hold for the whole pattern
    if (next_pattern) begin
      mode_d    = scan_ctrl_i.mode;
      phase_d   = PHASE_SHIFT;
      unload_d  = lbist_mode && lbist_i.unload;
      stagger_d = lbist_mode && active_i.stagger;
      cores_d   = lbist_mode ? lbist_i.cores[CORES-1:0] : '1;
      tail_d    = 1'b0;
      if (scan_ctrl_i.mode == MODE_COMPRESSED) begin
        phase_d = PHASE_MASK;
        ticks_d = mask_count;
      end else if (scan_ctrl_i.mode == MODE_FULL) begin
        ticks_d = TICK_WIDTH'(active_i.chain_length) << RATIO_LOG2;
      end else begin
        ticks_d = TICK_WIDTH'(active_i.chain_length);
      end
      if (scan_ctrl_i.mode != MODE_COMPRESSED && active_i.chain_length == '0) begin
        phase_d = unload_d ? PHASE_IDLE : PHASE_CAPTURE;
      end
    end else if (capture_done) begin
      phase_d = PHASE_IDLE;
    end else if (phase_done) begin
      ticks_d = ticks_q - 1'b1;
      phase_d = PHASE_CAPTURE;
      if (phase_q == PHASE_MASK && active_i.fill != '0) begin
        phase_d = PHASE_FILL;
        ticks_d = fill_count;
      end else if (phase_q != PHASE_SHIFT && shift_count != '0) begin
        phase_d = PHASE_SHIFT;
        ticks_d = shift_count;
      end else if (phase_q == PHASE_SHIFT && unload_q) begin
        phase_d = PHASE_IDLE;
      end
      // with stagger the later cores still shift on the last tick's edges
      if (phase_q == PHASE_SHIFT && stagger_q) begin
        phase_d = PHASE_SHIFT;
        tail_d  = 1'b1;
      end
    end else if (tail_q && div_q == TAIL_END) begin
      tail_d  = 1'b0;
      phase_d = unload_q ? PHASE_IDLE : PHASE_CAPTURE;
    end else if (tick) begin
      ticks_d = ticks_q - 1'b1;
    end

    // capture steps, with stagger one core of the seed after the other
    first_core = cores_d & (~cores_d + 1'b1);
    enter_capture = (phase_d == PHASE_CAPTURE) && (phase_q != PHASE_CAPTURE || capture_done);
    if (enter_capture) begin
      group_d   = '0;
      serial_d  = stagger_d && (cores_d != '0);
      current_d = first_core;
      waiting_d = cores_d & ~first_core;
      if (active_i.dead_cycles != '0) begin
        step_d = STEP_LEAD;
        span_d = active_i.dead_cycles;
      end else begin
        step_d = STEP_LAUNCH;
      end
    end else if (phase_q == PHASE_CAPTURE) begin
      case (step_q)
        STEP_LEAD: begin
          span_d = span_q - 1'b1;
          if (span_q == LAST_SPAN) step_d = STEP_LAUNCH;
        end
        STEP_LAUNCH: step_d = STEP_CAPTURE;
        STEP_CAPTURE: begin
          if (mode_q != MODE_COMPRESSED) div_d = CAPTURE_SETTLE;
          if (last_pulse) begin
            step_d = STEP_TRAIL;
            span_d = active_i.dead_cycles;
          end else begin
            if (group_q == LAST_GROUP) begin
              group_d   = '0;
              current_d = next_core;
              waiting_d = waiting_q & ~next_core;
            end else begin
              group_d = group_q + 1'b1;
            end
            if (active_i.group_gap != '0) begin
              step_d = STEP_GAP;
              span_d = active_i.group_gap;
            end else begin
              step_d = STEP_LAUNCH;
            end
          end
        end
        STEP_GAP: begin
          span_d = span_q - 1'b1;
          if (span_q == LAST_SPAN) step_d = STEP_LAUNCH;
        end
        STEP_TRAIL: span_d = span_q - 1'b1;
        default: step_d = STEP_LEAD;
      endcase
    end

    if (phase_d == PHASE_IDLE || phase_q == PHASE_IDLE) div_d = '0;

    if (scan_ctrl_i.stop) begin
      phase_d  = PHASE_IDLE;
      div_d    = '0;
      unload_d = 1'b0;
      tail_d   = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      mode_q <= MODE_MISSION;
      step_q <= STEP_LEAD;
      ticks_q <= '0;
      span_q <= '0;
      group_q <= '0;
      div_q <= '0;
      run_q <= 1'b0;
      unload_q <= 1'b0;
      stagger_q <= 1'b0;
      tail_q <= 1'b0;
      cores_q <= '0;
      serial_q <= 1'b0;
      current_q <= '0;
      waiting_q <= '0;
    end else begin
      phase_q <= phase_d;
      mode_q <= mode_d;
      step_q <= step_d;
      ticks_q <= ticks_d;
      span_q <= span_d;
      group_q <= group_d;
      div_q <= div_d;
      run_q <= scan_ctrl_i.run;
      unload_q <= unload_d;
      stagger_q <= stagger_d;
      tail_q <= tail_d;
      cores_q <= cores_d;
      serial_q <= serial_d;
      current_q <= current_d;
      waiting_q <= waiting_d;
    end
  end

  // Each core's edge is decoded into flops. The slots change only at a
  // commit, long before the first tick of a session.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < CORES; k++) edge_q[k] <= '0;
    end else begin
      for (int unsigned k = 0; k < CORES; k++) begin
        for (int unsigned e = 0; e < EDGES; e++) begin
          edge_q[k][e] <= (e < SLOT_EDGES) &&
              (core_edge(CFG, active_i.slots[k]) == EDGE_SLOT_WIDTH'(e));
        end
      end
    end
  end

  // shift ticks of the last cycles, one per edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_line_q <= '0;
    end else if (scan_ctrl_i.stop) begin
      shift_line_q <= '0;
    end else begin
      for (int unsigned e = EDGES - 1; e > 1; e--) shift_line_q[e] <= shift_line_q[e-1];
      shift_line_q[1] <= shift_tick;
    end
  end

  assign shift_line = {shift_line_q, shift_tick};

  for (genvar k = 0; k < CORES; k++) begin : g_core_shift
    assign shift_now[k] = cores_q[k] && (stagger_q ? |(edge_q[k] & shift_line) : shift_tick);
  end

  // outputs, three cycles ahead of the pins
  assign tick_o = tick;
  assign phase_o = phase_q;
  assign mode_o = mode_q;
  assign running_o = (phase_q != PHASE_IDLE);
  assign scan_enable_o = (phase_q != PHASE_CAPTURE);
  assign spread_o = stagger_q && (shift_line_q != '0);
  assign boundary_o = capture_done;
  assign unload_o = unload_q;
  assign lbist_start_o = next_pattern && lbist_mode;
  assign seed_end_o = seed_end;

  assign pulse_step = (phase_q == PHASE_CAPTURE) &&
                      (step_q == STEP_LAUNCH || step_q == STEP_CAPTURE);

  always_comb begin
    clock_enable_o = '0;
    for (int unsigned k = 0; k < CORES; k++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        clock_enable_o[k*GROUPS+g] = shift_now[k] ||
            (pulse_step && group_q == GROUP_WIDTH'(g) && (serial_q ? current_q[k] : cores_q[k]));
      end
    end
  end

  logic unused_settings;
  assign unused_settings = ^{active_i, scan_ctrl_i, lbist_i};

`ifndef SYNTHESIS
  localparam int unsigned SPACING_WIDTH = $clog2(CFG.SHIFT_DIV + 1);

  logic [SPACING_WIDTH-1:0] since_tick_q;
  logic [CORES-1:0] core_enabled;
  logic [CORES-1:0] core_pulsed;
  logic [EDGES-1:0] edges_shifted;
  logic [EDGES-1:0] edges_seen_q;
  logic [CORES-1:0] serial_seen_q;
  logic [ENABLES-1:0] capture_enables;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick_q <= SPACING_WIDTH'(CFG.SHIFT_DIV);
    end else if (tick) begin
      since_tick_q <= SPACING_WIDTH'(1);
    end else if (since_tick_q != SPACING_WIDTH'(CFG.SHIFT_DIV)) begin
      since_tick_q <= since_tick_q + 1'b1;
    end
  end

  always_comb begin
    edges_shifted   = '0;
    capture_enables = '0;
    for (int unsigned k = 0; k < CORES; k++) begin
      core_enabled[k] = |clock_enable_o[k*GROUPS+:GROUPS];
      core_pulsed[k]  = pulse_step && core_enabled[k];
      if (stagger_q && shift_now[k]) edges_shifted = edges_shifted | edge_q[k];
      if (pulse_step && (serial_q ? current_q[k] : cores_q[k])) begin
        capture_enables[k*GROUPS+int'(group_q)] = 1'b1;
      end
    end
  end

  // edges and cores seen since reset, for the cover points
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_seen_q  <= '0;
      serial_seen_q <= '0;
    end else begin
      edges_seen_q <= edges_seen_q | edges_shifted;
      if (serial_q) serial_seen_q <= serial_seen_q | core_pulsed;
    end
  end

  initial begin
    assert (CFG.SHIFT_DIV >= 4)
    else $fatal(1, "the scan port pipeline needs at least four cycles per tick");
    assert (RATIO >= 2 && (1 << RATIO_LOG2) == RATIO)
    else $fatal(1, "NUM_CHAINS / NUM_CHANNELS must be a power of two");
    assert (GROUPS >= 1 && (1 << GROUP_WIDTH) >= GROUPS)
    else $fatal(1, "capture groups do not fit the group counter");
    assert (CORES >= 1 && CORES <= MAX_CORES)
    else $fatal(1, "NUM_CORES must lie between 1 and MAX_CORES");
  end

  tick_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> since_tick_q >= SPACING_WIDTH'(CFG.SHIFT_DIV));

  stop_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ctrl_i.stop |=> phase_q == PHASE_IDLE);

  // one group at a time, on every core of the seed together or with stagger on one core
  capture_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == PHASE_CAPTURE |-> clock_enable_o == capture_enables);

  serial_core_a :
  assert property (@(posedge clk) disable iff (!rst_n) serial_q && pulse_step |-> $onehot(
      current_q
  ) && (current_q & ~cores_q) == '0);

  no_tick_in_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick |-> phase_q != PHASE_CAPTURE && phase_q != PHASE_IDLE);

  boundary_in_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_o |-> phase_q == PHASE_CAPTURE);

  unload_no_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_q && phase_q != PHASE_IDLE |-> phase_q == PHASE_SHIFT);

  lbist_start_on_go_a :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_start_o |-> lbist_i.go);

  // a core left out of the pattern is never clocked
  skipped_core_a :
  assert property (@(posedge clk) disable iff (!rst_n) (core_enabled & ~cores_q) == '0);

  // a staggered core shifts on its own edge of a tick, and the tail ends after the last edge
  stagger_edge_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stagger_q && scan_enable_o |-> (edges_shifted & ~shift_line) == '0);

  tail_no_tick_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q |-> !tick && stagger_q);

  tail_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      phase_q == PHASE_SHIFT && stagger_q && !scan_ctrl_i.stop
  ) && phase_q != PHASE_SHIFT |-> $past(
      shift_line_q[EDGES-1]
  ));

  phase_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q inside {PHASE_IDLE, PHASE_MASK,
                                                                        PHASE_FILL, PHASE_SHIFT,
                                                                        PHASE_CAPTURE});

  cp_stagger_every_edge :
  cover property (@(posedge clk) disable iff (!rst_n) edges_seen_q == '1);

  cp_serial_capture_every_core :
  cover property (@(posedge clk) disable iff (!rst_n) serial_seen_q == '1);

  cp_core_left_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      running_o && mode_q == MODE_LBIST && cores_q != '1 && cores_q != '0);
`endif

endmodule
