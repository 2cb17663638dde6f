module bfs_lbist_tb
  import bfs_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned MAX_CHAIN_LEN = 64,
    parameter int unsigned SHIFT_DIV = 4,
    parameter int unsigned NUM_CORES = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // scan control
    input  logic [                    2:0] mode_i,
    input  logic                           run_i,
    input  logic                           stop_i,
    input  logic                           scan_enable_i,
    input  logic                           hold_i,
    // active settings
    input  logic [                   12:0] chain_length_i,
    input  logic [                    3:0] dead_cycles_i,
    input  logic [                    3:0] group_gap_i,
    input  logic                           stagger_i,
    input  logic [                   23:0] slots_i,
    input  logic [                    4:0] seeds_i,
    input  logic [      16*PRPG_WIDTH-1:0] seed_i,
    input  logic [16*SEED_COUNT_WIDTH-1:0] count_i,
    input  logic [      16*MISR_WIDTH-1:0] signature_i,
    input  logic [         NUM_CHAINS-1:0] mask_i,
    input  logic [       16*MAX_CORES-1:0] skip_i,
    input  logic                           table_refused_i,
    input  logic                           budget_refused_i,
    // core pins
    output logic [         NUM_CHAINS-1:0] chain_in_o,
    input  logic [         NUM_CHAINS-1:0] chain_out_i,
    output logic                           core_scan_enable_o,
    output logic [        4*NUM_CORES-1:0] core_clock_enable_o,
    // results
    output logic                           done_o,
    output logic [                    7:0] status_o,
    output logic                           budget_error_o,
    output logic [          MAX_CORES-1:0] fail_cores_o,
    output logic [          MAX_CORES-1:0] pattern_cores_o,
    output logic                           idle_o,
    output logic [         MISR_WIDTH-1:0] signature_o,
    // controller state, used only to place aborts
    output logic [                    2:0] lbist_state_o
);

  function automatic cfg_t make_cfg();
    cfg_t cfg;
    cfg = CFG_DEFAULT;
    cfg.NUM_CHAINS = NUM_CHAINS;
    cfg.NUM_CHANNELS = 2;
    cfg.MAX_CHAIN_LEN = MAX_CHAIN_LEN;
    cfg.SHIFT_DIV = SHIFT_DIV;
    cfg.NUM_CORES = NUM_CORES;
    return cfg;
  endfunction

  localparam cfg_t CFG = make_cfg();

  scan_ctrl_t scan_ctrl;
  scan_cfg_t active;
  scan_stat_t scan_stat;
  lbist_ctrl_t lbist_ctrl;
  lbist_tick_t lbist_tick;
  lbist_status_t status;
  logic [NUM_CHAINS-1:0] lbist_chains;
  logic [NUM_CHAINS-1:0] fold_chains;

  always_comb begin
    scan_ctrl = '0;
    scan_ctrl.mode = mode_e'(mode_i);
    scan_ctrl.run = run_i;
    scan_ctrl.stop = stop_i;
    scan_ctrl.scan_enable = scan_enable_i;
    scan_ctrl.hold = hold_i;

    active = '0;
    active.mode = mode_e'(mode_i);
    active.chain_length = chain_length_i;
    active.fill = 8'(DEFAULT_FILL);
    active.dead_cycles = dead_cycles_i;
    active.group_gap = group_gap_i;
    active.lbist_seeds = seeds_i;
    active.stagger = stagger_i;
    active.slots = slots_i;
  end

  bfs_scan_port #(
      .CFG(CFG)
  ) u_scan_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .scan_ctrl_i        (scan_ctrl),
      .active_i           (active),
      .scan_stat_o        (scan_stat),
      .check_vector_o     (),
      .tick_allow_i       (1'b1),
      .lbist_ctrl_i       (lbist_ctrl),
      .lbist_tick_o       (lbist_tick),
      .lbist_chains_i     (lbist_chains),
      .fold_chains_o      (fold_chains),
      .scan_in_i          ('0),
      .scan_out_o         (),
      .scan_strobe_o      (),
      .chain_in_o         (chain_in_o),
      .chain_out_i        (chain_out_i),
      .core_scan_enable_o (core_scan_enable_o),
      .core_clock_enable_o(core_clock_enable_o)
  );

  bfs_lbist #(
      .CFG(CFG)
  ) u_lbist (
      .clk             (clk),
      .rst_n           (rst_n),
      .scan_ctrl_i     (scan_ctrl),
      .seeds_i         (seeds_i),
      .seed_i          (seed_i),
      .count_i         (count_i),
      .signature_i     (signature_i),
      .mask_i          (mask_i),
      .skip_i          (skip_i),
      .pattern_o       (lbist_ctrl),
      .tick_i          (lbist_tick),
      .chains_o        (lbist_chains),
      .fold_i          (fold_chains),
      .table_refused_i (table_refused_i),
      .budget_refused_i(budget_refused_i),
      .done_o          (done_o),
      .status_o        (status)
  );

  assign status_o = {
    status.running, status.done, status.pass, status.first_fail, status.config_error
  };
  assign budget_error_o = status.budget_error;
  assign fail_cores_o = status.fail_cores;
  assign pattern_cores_o = lbist_ctrl.cores;
  assign idle_o = scan_stat.idle;
  assign signature_o = u_lbist.signature;
  assign lbist_state_o = u_lbist.state_q;

endmodule
