module bfs_core_tb #(
    parameter int unsigned NUM_CHAINS   = 64,
    parameter int unsigned CHAIN_LENGTH = 16,
    parameter int unsigned PORT_CHAINS  = 512
) (
    // ports are sized for the largest configuration, the unused top bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [PORT_CHAINS-1:0] chain_in,
    output logic [PORT_CHAINS-1:0] chain_out,
    input  logic                   scan_enable,
    input  logic [            3:0] clock_enable,
    input  logic                   quiesce_req,
    output logic                   quiesce_ack,
    input  logic                   mission_valid,
    output logic                   mission_ready,
    input  logic [           31:0] mission_data,
    input  logic                   secret_load,
    input  logic [          127:0] secret_data,
    output logic                   result_valid,
    output logic [           31:0] result,
    input  logic [PORT_CHAINS-1:0] stuck_mask,
    input  logic [PORT_CHAINS-1:0] stuck_value
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [NUM_CHAINS-1:0] core_chain_out;

  bfs_sample_core #(
      .NUM_CHAINS  (NUM_CHAINS),
      .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .chain_in     (chain_in[NUM_CHAINS-1:0]),
      .chain_out    (core_chain_out),
      .scan_enable  (scan_enable),
      .clock_enable (clock_enable),
      .quiesce_req  (quiesce_req),
      .quiesce_ack  (quiesce_ack),
      .mission_valid(mission_valid),
      .mission_ready(mission_ready),
      .mission_data (mission_data),
      .secret_load  (secret_load),
      .secret_data  (secret_data),
      .result_valid (result_valid),
      .result       (result),
      .stuck_mask   (stuck_mask[NUM_CHAINS-1:0]),
      .stuck_value  (stuck_value[NUM_CHAINS-1:0])
  );

  assign chain_out = PORT_CHAINS'(core_chain_out);

endmodule
