module bfs_rsdec_tb #(
    parameter int unsigned RS_T = 4
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start_i,
    input  logic        byte_valid_i,
    input  logic [ 7:0] byte_i,
    input  logic        last_i,
    output logic        syndromes_done_o,
    output logic        solver_done_o,
    output logic        error_valid_o,
    output logic [ 7:0] error_group_o,
    output logic [63:0] errors_o,
    output logic        decision_valid_o,
    output logic        correctable_o
);

  localparam bfs_pkg::cfg_t CFG = '{
      NUM_CHAINS: bfs_pkg::CFG_DEFAULT.NUM_CHAINS,
      NUM_CHANNELS: bfs_pkg::CFG_DEFAULT.NUM_CHANNELS,
      MAX_CHAIN_LEN: bfs_pkg::CFG_DEFAULT.MAX_CHAIN_LEN,
      RS_T: RS_T,
      CAPTURE_GROUPS: bfs_pkg::CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: bfs_pkg::CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: bfs_pkg::CFG_DEFAULT.FLUSH_VERIFY,
      GRANT_IDLE_LOG2: bfs_pkg::CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: bfs_pkg::CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: bfs_pkg::CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: bfs_pkg::CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: bfs_pkg::CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: bfs_pkg::CFG_DEFAULT.MBIST_BUS_STAGES,
      PUF_REPEAT: bfs_pkg::CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: bfs_pkg::CFG_DEFAULT.MEM_ADDR_BITS
  };
  localparam int unsigned GROUP_WIDTH = $clog2(bfs_pkg::record_bytes(CFG) / 8 + 1);
  localparam int unsigned DEGREE_WIDTH = $clog2(RS_T + 1);

  logic [2*RS_T-1:0][7:0] syndromes;
  logic [RS_T:0][7:0] lambda;
  logic [RS_T-1:0][7:0] omega;
  logic [DEGREE_WIDTH-1:0] lambda_degree;
  logic omega_below;
  logic search_valid;
  logic [GROUP_WIDTH-1:0] search_group;
  logic search_last;
  logic [7:0] roots;
  logic [7:0][7:0] omega_values;
  logic [7:0][7:0] odd_values;
  logic [GROUP_WIDTH-1:0] error_group;

  bfs_rs_syndrome #(
      .CFG(CFG)
  ) u_syndrome (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (start_i),
      .byte_valid_i(byte_valid_i),
      .byte_i      (byte_i),
      .last_i      (last_i),
      .syndromes_o (syndromes),
      .done_o      (syndromes_done_o)
  );

  bfs_rs_solver #(
      .CFG(CFG)
  ) u_solver (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (syndromes_done_o),
      .syndromes_i    (syndromes),
      .done_o         (solver_done_o),
      .lambda_o       (lambda),
      .omega_o        (omega),
      .lambda_degree_o(lambda_degree),
      .omega_below_o  (omega_below)
  );

  bfs_rs_chien #(
      .CFG(CFG)
  ) u_chien (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (solver_done_o),
      .lambda_i     (lambda),
      .omega_i      (omega),
      .valid_o      (search_valid),
      .group_o      (search_group),
      .last_o       (search_last),
      .root_o       (roots),
      .omega_value_o(omega_values),
      .odd_value_o  (odd_values)
  );

  bfs_rs_forney #(
      .CFG(CFG)
  ) u_forney (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_i         (solver_done_o),
      .lambda_degree_i (lambda_degree),
      .omega_below_i   (omega_below),
      .valid_i         (search_valid),
      .group_i         (search_group),
      .last_i          (search_last),
      .root_i          (roots),
      .omega_value_i   (omega_values),
      .odd_value_i     (odd_values),
      .error_valid_o   (error_valid_o),
      .error_group_o   (error_group),
      .error_o         (errors_o),
      .decision_valid_o(decision_valid_o),
      .correctable_o   (correctable_o)
  );

  assign error_group_o = 8'(error_group);

endmodule
