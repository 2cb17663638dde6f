module bfs_scanpath_tb #(
    parameter int unsigned NUM_CHAINS = 256,
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned MAX_CHAIN_LEN = 1024,
    parameter int unsigned SHIFT_DIV = 4,
    parameter int unsigned PORT_CHAINS = 512,
    parameter int unsigned PORT_CHANNELS = 16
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
    // active settings
    input  logic [             12:0] chain_length_i,
    input  logic [              7:0] fill_i,
    input  logic [              3:0] dead_cycles_i,
    input  logic [              3:0] group_gap_i,
    input  logic                     tick_allow_i,
    input  logic                     key_valid_i,
    input  logic                     control_ready_i,
    // status
    output logic                     at_boundary_o,
    output logic                     idle_o,
    output logic [              2:0] phase_o,
    output logic [  PORT_CHAINS-1:0] check_vector_o,
    // pins
    input  logic [PORT_CHANNELS-1:0] scan_in_i,
    output logic [PORT_CHANNELS-1:0] scan_out_o,
    output logic                     scan_strobe_o,
    output logic [  PORT_CHAINS-1:0] chain_in_o,
    input  logic [  PORT_CHAINS-1:0] chain_out_i,
    output logic                     core_scan_enable_o,
    output logic [              3:0] core_clock_enable_o,
    // configuration seen by the harness
    output logic [             15:0] num_chains_o,
    output logic [             15:0] num_channels_o,
    output logic [             15:0] max_chain_len_o,
    output logic [             15:0] shift_div_o,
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
    return cfg;
  endfunction

  localparam bfs_pkg::cfg_t CFG = make_cfg();

  bfs_pkg::scan_ctrl_t scan_ctrl;
  bfs_pkg::scan_cfg_t active;
  bfs_pkg::scan_stat_t scan_stat;
  logic [NUM_CHAINS-1:0] check_vector;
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

    active = '0;
    active.mode = bfs_pkg::mode_e'(mode_i);
    active.chain_length = chain_length_i;
    active.fill = fill_i;
    active.dead_cycles = dead_cycles_i;
    active.group_gap = group_gap_i;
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
      .lbist_ctrl_i       ('0),
      .lbist_tick_o       (),
      .lbist_chains_i     ('0),
      .fold_chains_o      (),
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
      .core_clock_enable_o(core_clock_enable_o)
  );

  assign at_boundary_o = scan_stat.at_boundary;
  assign idle_o = scan_stat.idle;
  assign phase_o = scan_stat.phase;
  assign check_vector_o = PORT_CHAINS'(check_vector);
  assign scan_out_o = PORT_CHANNELS'(scan_out);
  assign chain_in_o = PORT_CHAINS'(chain_in);

  assign num_chains_o = 16'(NUM_CHAINS);
  assign num_channels_o = 16'(NUM_CHANNELS);
  assign max_chain_len_o = 16'(MAX_CHAIN_LEN);
  assign shift_div_o = 16'(SHIFT_DIV);
  assign flush_verify_o = 16'(CFG.FLUSH_VERIFY);

endmodule
