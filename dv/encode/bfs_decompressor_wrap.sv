module bfs_decompressor_wrap #(
    parameter int unsigned NUM_CHAINS   = 256,
    parameter int unsigned NUM_CHANNELS = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear_i,
    input  logic         step_i,
    // upper channels unused below sixteen channels
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 15:0] inject_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [511:0] chains_o
);

  function automatic bfs_pkg::cfg_t sweep_cfg();
    bfs_pkg::cfg_t cfg;
    cfg = bfs_pkg::CFG_DEFAULT;
    cfg.NUM_CHAINS = NUM_CHAINS;
    cfg.NUM_CHANNELS = NUM_CHANNELS;
    return cfg;
  endfunction

  localparam bfs_pkg::cfg_t CFG = sweep_cfg();

  logic [NUM_CHAINS-1:0] chains;

  bfs_decompressor #(
      .CFG(CFG)
  ) decompressor (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (clear_i),
      .step_i  (step_i),
      .inject_i(inject_i[NUM_CHANNELS-1:0]),
      .chains_o(chains)
  );

  // pad to the widest sweep point so one harness serves every build
  always_comb begin
    chains_o = '0;
    chains_o[NUM_CHAINS-1:0] = chains;
  end

endmodule
