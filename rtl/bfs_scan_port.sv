module bfs_scan_port #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT,
    parameter type ctrl_t = bfs_pkg::scan_ctrl_t,
    parameter type active_t = bfs_pkg::scan_cfg_t,
    parameter type lbist_t = bfs_pkg::lbist_ctrl_t,
    localparam int unsigned CONTROL_BITS = bfs_pkg::butterfly_bits(CFG)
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
    output logic                 [CFG.CAPTURE_GROUPS-1:0] core_clock_enable_o
);

  import bfs_pkg::*;

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned NUM_CHANNELS = CFG.NUM_CHANNELS;
  localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS;
  localparam int unsigned LAST_RANK = NUM_CHAINS - NUM_CHANNELS;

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
    logic [GROUPS-1:0] clock_enable;
    phase_e phase;
  } stage_t;

  // capture sequencer
  logic seq_tick;
  phase_e seq_phase;
  mode_e seq_mode;
  logic seq_running;
  logic seq_scan_enable;
  logic [GROUPS-1:0] seq_clock_enable;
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

  // chain inputs
  logic [NUM_CHAINS-1:0] chain_in_d;

  always_comb begin
    chain_in_d = '0;
    if (stage2_q.shift && !scan_ctrl_i.flush_shift) begin
      if (stage2_q.compressed) chain_in_d = permuted;
      else if (stage2_q.full) chain_in_d = stitch_in;
      else if (stage2_q.lbist && !stage2_q.unload) chain_in_d = lbist_chains_i;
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

  // core enables
  logic              mission;
  logic [GROUPS-1:0] clock_enable_d;
  logic              scan_enable_d;

  assign mission = (scan_ctrl_i.mode == MODE_MISSION || scan_ctrl_i.mode == MODE_LOCKED) &&
                   !scan_ctrl_i.scan_enable && !scan_ctrl_i.hold;

  always_comb begin
    clock_enable_d = '0;
    scan_enable_d  = scan_ctrl_i.scan_enable;
    if (stage2_q.running && !scan_ctrl_i.stop) scan_enable_d = stage2_q.scan_enable;

    if (scan_ctrl_i.flush_shift) begin
      clock_enable_d = '1;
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

  // flush check, aligned with the chain output of each flush shift as it
  // leaves the chain_out register
  logic                  check_delay_q[2];
  logic [NUM_CHAINS-1:0] check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_delay_q[0] <= 1'b0;
      check_delay_q[1] <= 1'b0;
      check_q          <= '0;
    end else begin
      check_delay_q[0] <= scan_ctrl_i.flush_shift && scan_ctrl_i.flush_check;
      check_delay_q[1] <= check_delay_q[0];
      if (scan_ctrl_i.flush_clear) begin
        check_q <= '0;
      end else if (check_delay_q[1]) begin
        check_q <= check_q | chain_out_q;
      end
    end
  end

  assign check_vector_o = check_q;

  // lbist fold at the alignment of the flush check
  assign lbist_tick_o.start = seq_lbist_start;
  assign lbist_tick_o.shift = stage2_q.shift && stage2_q.lbist;
  assign lbist_tick_o.unload = stage2_q.unload;
  assign lbist_tick_o.seed_end = stage2_q.seed_end;
  assign fold_chains_o = chain_out_q;

  // status at pin time
  assign scan_stat_o.at_boundary = stage3_q.boundary;
  assign scan_stat_o.idle = !(seq_running || stage1_q.running || stage2_q.running ||
                              stage3_q.running);
  assign scan_stat_o.phase = stage3_q.phase;

  logic unused_stage;
  assign unused_stage = ^{stage3_q, stage4_q.running, stage4_q.tick, stage4_q.boundary,
                          stage4_q.full, stage4_q.scan_enable, stage4_q.clock_enable,
                          stage4_q.phase, stage1_q.mask, stage2_q.mask, stage2_q.fill,
                          stage2_q.boundary, stage2_q.phase, stage1_q.lbist, stage1_q.unload,
                          stage1_q.seed_end, stage3_q.lbist, stage4_q.lbist, stage4_q.unload,
                          stage4_q.seed_end};

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned SPACING_WIDTH = $clog2(CFG.SHIFT_DIV + 1);
  localparam int unsigned PULSE_WIDTH = 2;
  localparam logic [PULSE_WIDTH-1:0] PULSE_PAIR = 2'd2;

  logic [SPACING_WIDTH-1:0] since_strobe_q;
  logic [PULSE_WIDTH-1:0] pulses_q[GROUPS];
  logic capture_pins;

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

  logic [GROUPS-1:0] pair_missed;
  logic [GROUPS-1:0] launch_now;

  for (genvar group = 0; group < GROUPS; group++) begin : g_pulse_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pulses_q[group] <= '0;
      end else if (!capture_pins || scan_stat_o.at_boundary) begin
        pulses_q[group] <= '0;
      end else if (core_clock_enable_o[group] && pulses_q[group] != '1) begin
        pulses_q[group] <= pulses_q[group] + 1'b1;
      end
    end

    assign pair_missed[group] = capture_pins && scan_stat_o.at_boundary &&
        (pulses_q[group] + PULSE_WIDTH'(core_clock_enable_o[group])) != PULSE_PAIR;
    assign launch_now[group] = capture_pins && core_clock_enable_o[group] &&
        pulses_q[group] == '0 && !scan_ctrl_i.stop;
  end

  // exactly one launch and one capture per group, on consecutive cycles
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
      scan_ctrl_i.flush_shift |=> chain_in_o == '0 && core_clock_enable_o == '1);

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
