module bfs_keystream_tb #(
    parameter int unsigned NUM_CHAINS = 256,
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned PORT_CHAINS = 512,
    parameter int unsigned PORT_TICK = 32,
    parameter int unsigned PORT_CONTROL = 2304
) (
    input logic clk,
    input logic rst_n,

    // keys and lifetime
    input logic [bfs_pkg::KEY_WIDTH-1:0] test_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] scan_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] session_key_i,
    input logic                          stage_i,
    input logic                          commit_i,
    input logic                          drop_i,
    input logic                          grant_i,
    input logic                          open_i,

    // cmac traffic
    input  logic                                req_valid_i,
    output logic                                req_ready_o,
    input  logic [                         1:0] req_msg_i,
    input  logic [    bfs_pkg::NONCE_WIDTH-1:0] req_nonce_i,
    input  logic [bfs_pkg::DEVICE_ID_WIDTH-1:0] req_device_id_i,
    input  logic [    bfs_pkg::LEVEL_WIDTH-1:0] req_level_i,
    output logic                                rsp_valid_o,
    output logic [      bfs_pkg::TAG_WIDTH-1:0] rsp_tag_o,

    // consumer side
    output logic                    tick_valid_o,
    output logic [   PORT_TICK-1:0] tick_bits_o,
    input  logic                    tick_take_i,
    output logic [PORT_CONTROL-1:0] control_o,
    output logic                    control_ready_o,
    input  logic                    control_advance_i,

    // butterfly on the current control
    // ports are sized for the largest configuration, the unused top bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [PORT_CHAINS-1:0] butterfly_in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [PORT_CHAINS-1:0] butterfly_out_o,

    // engine observation
    output logic                            aes_accept_o,
    output logic [bfs_pkg::KEY_WIDTH-1:0]   aes_key_o,
    output logic [bfs_pkg::BLOCK_WIDTH-1:0] aes_block_o,
    output logic                            aes_out_valid_o,
    output logic                            stream_pending_o,
    output logic                            stream_issue_o,
    output logic                            stream_return_o,
    output logic                            cmac_pending_o,
    output logic                            cmac_issue_o,

    // configuration seen by the harness
    output logic [15:0] num_chains_o,
    output logic [15:0] num_channels_o
);

  function automatic bfs_pkg::cfg_t make_cfg();
    bfs_pkg::cfg_t cfg;
    cfg = bfs_pkg::CFG_DEFAULT;
    cfg.NUM_CHAINS = NUM_CHAINS;
    cfg.NUM_CHANNELS = NUM_CHANNELS;
    cfg.SHIFT_DIV = NUM_CHANNELS > 12 ? 6 : 4;
    return cfg;
  endfunction

  localparam bfs_pkg::cfg_t CFG = make_cfg();
  localparam int unsigned CONTROL_BITS = bfs_pkg::butterfly_bits(CFG);

  bfs_pkg::cmac_req_t cmac_req;
  bfs_pkg::cmac_rsp_t cmac_rsp;

  logic cmac_aes_req_valid;
  logic cmac_aes_req_ready;
  bfs_pkg::aes_req_t cmac_aes_req;
  logic cmac_aes_rsp_valid;
  bfs_pkg::aes_rsp_t cmac_aes_rsp;
  logic ks_aes_req_valid;
  logic ks_aes_req_ready;
  bfs_pkg::aes_req_t ks_aes_req;
  logic ks_aes_rsp_valid;
  bfs_pkg::aes_rsp_t ks_aes_rsp;
  logic [bfs_pkg::KEY_WIDTH-1:0] keystream_key;

  logic aes_in_valid;
  logic aes_in_ready;
  logic [bfs_pkg::KEY_WIDTH-1:0] aes_key;
  logic [bfs_pkg::BLOCK_WIDTH-1:0] aes_block;
  logic aes_out_valid;
  logic [bfs_pkg::BLOCK_WIDTH-1:0] aes_out_block;

  logic [2*NUM_CHANNELS-1:0] tick_bits;
  logic [CONTROL_BITS-1:0] control;
  logic [NUM_CHAINS-1:0] permuted;

  assign cmac_req.msg = bfs_pkg::cmac_msg_e'(req_msg_i);
  assign cmac_req.nonce = req_nonce_i;
  assign cmac_req.device_id = req_device_id_i;
  assign cmac_req.level = bfs_pkg::level_e'(req_level_i);

  bfs_cmac u_cmac (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (cmac_req),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (cmac_rsp),
      .puf_req_valid_i(1'b0),
      .puf_req_ready_o(),
      .puf_req_i      ('0),
      .puf_rsp_valid_o(),
      .puf_rsp_o      (),
      .secret_i       ('0),
      .aes_req_valid_o(cmac_aes_req_valid),
      .aes_req_ready_i(cmac_aes_req_ready),
      .aes_req_o      (cmac_aes_req),
      .aes_rsp_valid_i(cmac_aes_rsp_valid),
      .aes_rsp_i      (cmac_aes_rsp)
  );

  assign rsp_tag_o = cmac_rsp.tag;

  bfs_keystream #(
      .CFG(CFG)
  ) u_keystream (
      .clk              (clk),
      .rst_n            (rst_n),
      .session_key_i    (session_key_i),
      .stage_i          (stage_i),
      .commit_i         (commit_i),
      .drop_i           (drop_i),
      .grant_i          (grant_i),
      .open_i           (open_i),
      .aes_req_valid_o  (ks_aes_req_valid),
      .aes_req_ready_i  (ks_aes_req_ready),
      .aes_req_o        (ks_aes_req),
      .aes_rsp_valid_i  (ks_aes_rsp_valid),
      .aes_rsp_i        (ks_aes_rsp),
      .key_o            (keystream_key),
      .tick_valid_o     (tick_valid_o),
      .tick_bits_o      (tick_bits),
      .tick_take_i      (tick_take_i),
      .control_o        (control),
      .control_ready_o  (control_ready_o),
      .control_advance_i(control_advance_i)
  );

  bfs_aes_arbiter u_arbiter (
      .clk                (clk),
      .rst_n              (rst_n),
      .client0_req_valid_i(cmac_aes_req_valid),
      .client0_req_ready_o(cmac_aes_req_ready),
      .client0_req_i      (cmac_aes_req),
      .client0_rsp_valid_o(cmac_aes_rsp_valid),
      .client0_rsp_o      (cmac_aes_rsp),
      .client1_req_valid_i(ks_aes_req_valid),
      .client1_req_ready_o(ks_aes_req_ready),
      .client1_req_i      (ks_aes_req),
      .client1_rsp_valid_o(ks_aes_rsp_valid),
      .client1_rsp_o      (ks_aes_rsp),
      .test_key_i         (test_key_i),
      .scan_key_i         (scan_key_i),
      .session_key_i      (keystream_key),
      .puf_key_i          ('0),
      .aes_in_valid_o     (aes_in_valid),
      .aes_in_ready_i     (aes_in_ready),
      .aes_key_o          (aes_key),
      .aes_block_o        (aes_block),
      .aes_out_valid_i    (aes_out_valid),
      .aes_out_block_i    (aes_out_block)
  );

  bfs_aes u_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (aes_in_valid),
      .in_ready_o (aes_in_ready),
      .key_i      (aes_key),
      .block_i    (aes_block),
      .out_valid_o(aes_out_valid),
      .out_block_o(aes_out_block)
  );

  bfs_butterfly #(
      .CFG(CFG)
  ) u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .data_i   (butterfly_in_i[NUM_CHAINS-1:0]),
      .control_i(control),
      .data_o   (permuted)
  );

  assign tick_bits_o = PORT_TICK'(tick_bits);
  assign control_o = PORT_CONTROL'(control);
  assign butterfly_out_o = PORT_CHAINS'(permuted);

  assign aes_accept_o = aes_in_valid && aes_in_ready;
  assign aes_key_o = aes_key;
  assign aes_block_o = aes_block;
  assign aes_out_valid_o = aes_out_valid;
  assign stream_pending_o = ks_aes_req_valid;
  assign stream_issue_o = ks_aes_req_valid && ks_aes_req_ready;
  assign stream_return_o = ks_aes_rsp_valid;
  assign cmac_pending_o = cmac_aes_req_valid;
  assign cmac_issue_o = cmac_aes_req_valid && cmac_aes_req_ready;

  assign num_chains_o = 16'(NUM_CHAINS);
  assign num_channels_o = 16'(NUM_CHANNELS);

endmodule
