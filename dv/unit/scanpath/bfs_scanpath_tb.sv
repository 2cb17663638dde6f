module bfs_scanpath_tb #(
    parameter int unsigned NUM_CHAINS = 256,
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned MAX_CHAIN_LEN = 1024,
    parameter int unsigned SHIFT_DIV = 4,
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned PORT_CHAINS = 512,
    parameter int unsigned PORT_CHANNELS = 16,
    parameter int unsigned PORT_ENABLES = 4 * bfs_pkg::MAX_CORES
) (
    // ports are sized for the largest configuration, the unused top bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     clk,
    input  logic                     rst_n,
    // scan control
    input  logic [              2:0] mode_i,
    input  logic                     open_i,
    input  logic                     run_i,
    input  logic                     stop_i,
    input  logic                     scan_enable_i,
    input  logic                     flush_shift_i,
    input  logic                     flush_check_i,
    input  logic                     flush_clear_i,
    input  logic                     hold_i,
    input  logic                     flush_stagger_i,
    input  logic [             23:0] flush_slots_i,
    // active settings
    input  logic [             12:0] chain_length_i,
    input  logic [              7:0] fill_i,
    input  logic [              3:0] dead_cycles_i,
    input  logic [              3:0] group_gap_i,
    input  logic                     stagger_i,
    input  logic [             23:0] slots_i,
    input  logic [             63:0] weights_i,
    input  logic                     tick_allow_i,
    input  logic                     key_valid_i,
    input  logic                     control_ready_i,
    // status
    output logic                     at_boundary_o,
    output logic                     idle_o,
    output logic [              2:0] phase_o,
    output logic [  PORT_CHAINS-1:0] check_vector_o,
    // lbist controller stand-in
    input  logic                     lbist_go_i,
    input  logic                     lbist_unload_i,
    input  logic [              7:0] lbist_cores_i,
    input  logic [  PORT_CHAINS-1:0] lbist_chains_i,
    output logic                     lbist_start_o,
    output logic                     lbist_shift_o,
    output logic                     lbist_unload_o,
    output logic                     lbist_seed_end_o,
    output logic [  PORT_CHAINS-1:0] fold_chains_o,
    // pins
    input  logic [PORT_CHANNELS-1:0] scan_in_i,
    output logic [PORT_CHANNELS-1:0] scan_out_o,
    output logic                     scan_strobe_o,
    output logic [  PORT_CHAINS-1:0] chain_in_o,
    input  logic [  PORT_CHAINS-1:0] chain_out_i,
    output logic                     core_scan_enable_o,
    output logic [ PORT_ENABLES-1:0] core_clock_enable_o,
    // configuration seen by the harness
    output logic [             15:0] num_chains_o,
    output logic [             15:0] num_channels_o,
    output logic [             15:0] max_chain_len_o,
    output logic [             15:0] shift_div_o,
    output logic [             15:0] num_cores_o,
    output logic [             15:0] flush_verify_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic bfs_pkg::cfg_t make_cfg();
    bfs_pkg::cfg_t cfg;
    cfg = bfs_pkg::CFG_DEFAULT;
    cfg.NUM_CHAINS = NUM_CHAINS;
    cfg.NUM_CHANNELS = NUM_CHANNELS;
    cfg.MAX_CHAIN_LEN = MAX_CHAIN_LEN;
    cfg.SHIFT_DIV = SHIFT_DIV;
    cfg.NUM_CORES = NUM_CORES;
    return cfg;
  endfunction

  localparam bfs_pkg::cfg_t CFG = make_cfg();

  bfs_pkg::scan_ctrl_t scan_ctrl;
  bfs_pkg::scan_cfg_t active;
  bfs_pkg::scan_stat_t scan_stat;
  bfs_pkg::lbist_ctrl_t lbist_ctrl;
  bfs_pkg::lbist_tick_t lbist_tick;
  logic [NUM_CHAINS-1:0] check_vector;
  logic [NUM_CHAINS-1:0] fold_chains;
  logic [4*NUM_CORES-1:0] clock_enable;
  logic [NUM_CHANNELS-1:0] scan_out;
  logic [NUM_CHAINS-1:0] chain_in;

  always_comb begin
    scan_ctrl = '0;
    scan_ctrl.mode = bfs_pkg::mode_e'(mode_i);
    scan_ctrl.open = open_i;
    scan_ctrl.run = run_i;
    scan_ctrl.stop = stop_i;
    scan_ctrl.scan_enable = scan_enable_i;
    scan_ctrl.flush_shift = flush_shift_i;
    scan_ctrl.flush_check = flush_check_i;
    scan_ctrl.flush_clear = flush_clear_i;
    scan_ctrl.hold = hold_i;
    scan_ctrl.stagger = flush_stagger_i;
    scan_ctrl.slots = flush_slots_i;

    active = '0;
    active.mode = bfs_pkg::mode_e'(mode_i);
    active.chain_length = chain_length_i;
    active.fill = fill_i;
    active.dead_cycles = dead_cycles_i;
    active.group_gap = group_gap_i;
    active.stagger = stagger_i;
    active.slots = slots_i;
    active.weights = weights_i;

    lbist_ctrl.go = lbist_go_i;
    lbist_ctrl.unload = lbist_unload_i;
    lbist_ctrl.cores = lbist_cores_i;
  end

  bfs_scan_port #(
      .CFG(CFG)
  ) u_scan_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .scan_ctrl_i        (scan_ctrl),
      .active_i           (active),
      .scan_stat_o        (scan_stat),
      .check_vector_o     (check_vector),
      .tick_allow_i       (tick_allow_i),
      .lbist_ctrl_i       (lbist_ctrl),
      .lbist_tick_o       (lbist_tick),
      .lbist_chains_i     (lbist_chains_i[NUM_CHAINS-1:0]),
      .fold_chains_o      (fold_chains),
      // a keystream of zeros and the identity butterfly, so the pins carry plain
      // data; a stall comes from tick_allow_i, key_valid_i or control_ready_i
      .key_tick_valid_i   (key_valid_i),
      .key_tick_bits_i    ('0),
      .key_tick_take_o    (),
      .control_i          ('0),
      .control_ready_i    (control_ready_i),
      .control_advance_o  (),
      .scan_in_i          (scan_in_i[NUM_CHANNELS-1:0]),
      .scan_out_o         (scan_out),
      .scan_strobe_o      (scan_strobe_o),
      .chain_in_o         (chain_in),
      .chain_out_i        (chain_out_i[NUM_CHAINS-1:0]),
      .core_scan_enable_o (core_scan_enable_o),
      .core_clock_enable_o(clock_enable)
  );

  assign at_boundary_o = scan_stat.at_boundary;
  assign idle_o = scan_stat.idle;
  assign phase_o = scan_stat.phase;
  assign check_vector_o = PORT_CHAINS'(check_vector);
  assign scan_out_o = PORT_CHANNELS'(scan_out);
  assign chain_in_o = PORT_CHAINS'(chain_in);
  assign core_clock_enable_o = PORT_ENABLES'(clock_enable);
  assign lbist_start_o = lbist_tick.start;
  assign lbist_shift_o = lbist_tick.shift;
  assign lbist_unload_o = lbist_tick.unload;
  assign lbist_seed_end_o = lbist_tick.seed_end;
  assign fold_chains_o = PORT_CHAINS'(fold_chains);

  assign num_chains_o = 16'(NUM_CHAINS);
  assign num_channels_o = 16'(NUM_CHANNELS);
  assign max_chain_len_o = 16'(MAX_CHAIN_LEN);
  assign shift_div_o = 16'(SHIFT_DIV);
  assign num_cores_o = 16'(NUM_CORES);
  assign flush_verify_o = 16'(CFG.FLUSH_VERIFY);

endmodule
