module bfs_decomp_tb #(
    parameter int unsigned NUM_CHAINS = 256,
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned PORT_CHAINS = 512,
    parameter int unsigned PORT_CHANNELS = 16
) (
    // ports are sized for the largest configuration, the unused top bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear_i,
    input  logic                     step_i,
    input  logic [PORT_CHANNELS-1:0] inject_i,
    output logic [  PORT_CHAINS-1:0] chains_o,
    input  logic                     mask_shift_i,
    input  logic [PORT_CHANNELS-1:0] mask_in_i,
    input  logic [  PORT_CHAINS-1:0] compact_chains_i,
    output logic [PORT_CHANNELS-1:0] channels_o,
    input  logic                     misr_clear_i,
    input  logic                     misr_step_i,
    output logic [             63:0] signature_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic bfs_pkg::cfg_t make_cfg();
    bfs_pkg::cfg_t cfg;
    cfg = bfs_pkg::CFG_DEFAULT;
    cfg.NUM_CHAINS = NUM_CHAINS;
    cfg.NUM_CHANNELS = NUM_CHANNELS;
    return cfg;
  endfunction

  localparam bfs_pkg::cfg_t CFG = make_cfg();

  logic [  NUM_CHAINS-1:0] chains;
  logic [NUM_CHANNELS-1:0] channels;

  bfs_decompressor #(
      .CFG(CFG)
  ) u_decompressor (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (clear_i),
      .step_i  (step_i),
      .inject_i(inject_i[NUM_CHANNELS-1:0]),
      .chains_o(chains)
  );

  bfs_compactor #(
      .CFG(CFG)
  ) u_compactor (
      .clk         (clk),
      .rst_n       (rst_n),
      .mask_shift_i(mask_shift_i),
      .mask_in_i   (mask_in_i[NUM_CHANNELS-1:0]),
      .chains_i    (compact_chains_i[NUM_CHAINS-1:0]),
      .channels_o  (channels)
  );

  bfs_misr #(
      .CFG(CFG)
  ) u_misr (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (misr_clear_i),
      .step_i     (misr_step_i),
      .chains_i   (compact_chains_i[NUM_CHAINS-1:0]),
      .signature_o(signature_o)
  );

  assign chains_o   = PORT_CHAINS'(chains);
  assign channels_o = PORT_CHANNELS'(channels);

endmodule
