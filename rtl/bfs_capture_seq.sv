module bfs_capture_seq #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT,
    parameter type ctrl_t = bfs_pkg::scan_ctrl_t,
    parameter type active_t = bfs_pkg::scan_cfg_t,
    parameter type lbist_t = bfs_pkg::lbist_ctrl_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  ctrl_t                                    scan_ctrl_i,
    input  active_t                                  active_i,
    input  logic                                     tick_allow_i,
    input  lbist_t                                   lbist_i,
    output logic                                     tick_o,
    output bfs_pkg::phase_e                          phase_o,
    output bfs_pkg::mode_e                           mode_o,
    output logic                                     running_o,
    output logic                                     scan_enable_o,
    output logic            [CFG.CAPTURE_GROUPS-1:0] clock_enable_o,
    output logic                                     boundary_o,
    output logic                                     unload_o,
    output logic                                     lbist_start_o,
    output logic                                     seed_end_o
);

  import bfs_pkg::*;

  localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS;
  localparam int unsigned GROUP_WIDTH = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam logic [GROUP_WIDTH-1:0] LAST_GROUP = GROUP_WIDTH'(GROUPS - 1);
  localparam int unsigned RATIO = chains_per_channel(CFG);
  localparam int unsigned RATIO_LOG2 = $clog2(RATIO);
  localparam int unsigned LENGTH_WIDTH = $bits(active_i.chain_length);
  localparam int unsigned SPAN_WIDTH = $bits(active_i.dead_cycles);
  localparam int unsigned TICK_WIDTH = LENGTH_WIDTH + RATIO_LOG2 + 1;
  localparam int unsigned DIV_WIDTH = $clog2(CFG.SHIFT_DIV);
  localparam logic [DIV_WIDTH-1:0] DIV_RELOAD = DIV_WIDTH'(CFG.SHIFT_DIV - 1);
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

  logic scan_mode;
  logic lbist_mode;
  logic start;
  logic next_pattern;
  logic enter_capture;
  logic tick;
  logic phase_done;
  logic capture_done;
  logic seed_end;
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
                (div_q == '0) && tick_allow_i && !scan_ctrl_i.stop;
  assign phase_done = tick && (ticks_q == LAST_TICK);

  // last cycle of the capture phase
  assign capture_done = (phase_q == PHASE_CAPTURE) &&
      (((step_q == STEP_CAPTURE) && (group_q == LAST_GROUP) && (active_i.dead_cycles == '0)) ||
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

    if (tick) begin
      div_d = DIV_RELOAD;
    end else if (div_q != '0) begin
      div_d = div_q - 1'b1;
    end

    // a pattern enters at its first phase with a non-zero length
    if (next_pattern) begin
      mode_d   = scan_ctrl_i.mode;
      phase_d  = PHASE_SHIFT;
      unload_d = lbist_mode && lbist_i.unload;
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
    end else if (tick) begin
      ticks_d = ticks_q - 1'b1;
    end

    // capture steps
    enter_capture = (phase_d == PHASE_CAPTURE) && (phase_q != PHASE_CAPTURE || capture_done);
    if (enter_capture) begin
      group_d = '0;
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
          if (group_q == LAST_GROUP) begin
            step_d = STEP_TRAIL;
            span_d = active_i.dead_cycles;
          end else if (active_i.group_gap != '0) begin
            step_d = STEP_GAP;
            span_d = active_i.group_gap;
          end else begin
            step_d  = STEP_LAUNCH;
            group_d = group_q + 1'b1;
          end
        end
        STEP_GAP: begin
          span_d = span_q - 1'b1;
          if (span_q == LAST_SPAN) begin
            step_d  = STEP_LAUNCH;
            group_d = group_q + 1'b1;
          end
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
    end
  end

  // outputs, three cycles ahead of the pins
  assign tick_o = tick;
  assign phase_o = phase_q;
  assign mode_o = mode_q;
  assign running_o = (phase_q != PHASE_IDLE);
  assign scan_enable_o = (phase_q != PHASE_CAPTURE);
  assign boundary_o = capture_done;
  assign unload_o = unload_q;
  assign lbist_start_o = next_pattern && lbist_mode;
  assign seed_end_o = seed_end;

  always_comb begin
    clock_enable_o = '0;
    if (tick && phase_q == PHASE_SHIFT) begin
      clock_enable_o = '1;
    end else if (phase_q == PHASE_CAPTURE &&
                 (step_q == STEP_LAUNCH || step_q == STEP_CAPTURE)) begin
      clock_enable_o[group_q] = 1'b1;
    end
  end

  logic unused_settings;
  assign unused_settings = ^{active_i, scan_ctrl_i};

`ifndef SYNTHESIS
  localparam int unsigned SPACING_WIDTH = $clog2(CFG.SHIFT_DIV + 1);

  logic [SPACING_WIDTH-1:0] since_tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick_q <= SPACING_WIDTH'(CFG.SHIFT_DIV);
    end else if (tick) begin
      since_tick_q <= SPACING_WIDTH'(1);
    end else if (since_tick_q != SPACING_WIDTH'(CFG.SHIFT_DIV)) begin
      since_tick_q <= since_tick_q + 1'b1;
    end
  end

  initial begin
    assert (CFG.SHIFT_DIV >= 4)
    else $fatal(1, "the scan port pipeline needs at least four cycles per tick");
    assert (RATIO >= 2 && (1 << RATIO_LOG2) == RATIO)
    else $fatal(1, "NUM_CHAINS / NUM_CHANNELS must be a power of two");
    assert (GROUPS >= 1 && (1 << GROUP_WIDTH) >= GROUPS)
    else $fatal(1, "capture groups do not fit the group counter");
  end

  tick_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> since_tick_q >= SPACING_WIDTH'(CFG.SHIFT_DIV));

  stop_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ctrl_i.stop |=> phase_q == PHASE_IDLE);

  capture_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == PHASE_CAPTURE |-> $onehot0(
      clock_enable_o
  ));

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

  phase_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q inside {PHASE_IDLE, PHASE_MASK,
                                                                        PHASE_FILL, PHASE_SHIFT,
                                                                        PHASE_CAPTURE});
`endif

endmodule
