module bfs_encoder_tb #(
    parameter int unsigned RS_T = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         start_i,
    input  logic         clear_i,
    input  logic         valid_i,
    input  logic [  7:0] byte_i,
    output logic         done_o,
    output logic [127:0] parity_o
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

  logic [2*RS_T-1:0][7:0] parity;

  bfs_rs_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (start_i),
      .clear_i (clear_i),
      .valid_i (valid_i),
      .byte_i  (byte_i),
      .done_o  (done_o),
      .parity_o(parity)
  );

  assign parity_o = 128'(parity);

endmodule
