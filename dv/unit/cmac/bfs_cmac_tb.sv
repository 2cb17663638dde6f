module bfs_cmac_tb (
    input logic clk,
    input logic rst_n,

    // keys
    input logic [bfs_pkg::KEY_WIDTH-1:0] test_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] scan_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] session_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] puf_key_i,

    // message requests
    input  logic                                req_valid_i,
    output logic                                req_ready_o,
    input  logic [                         1:0] req_msg_i,
    input  logic [    bfs_pkg::NONCE_WIDTH-1:0] req_nonce_i,
    input  logic [bfs_pkg::DEVICE_ID_WIDTH-1:0] req_device_id_i,
    input  logic [    bfs_pkg::LEVEL_WIDTH-1:0] req_level_i,
    output logic                                rsp_valid_o,
    output logic [                         1:0] rsp_msg_o,
    output logic [      bfs_pkg::TAG_WIDTH-1:0] rsp_tag_o,

    // puf controller requests
    input  logic                                 puf_req_valid_i,
    output logic                                 puf_req_ready_o,
    input  logic [                          1:0] puf_req_msg_i,
    input  logic [bfs_pkg::PUF_SECRET_WIDTH-1:0] secret_i,
    output logic                                 puf_rsp_valid_o,
    output logic [                          1:0] puf_rsp_msg_o,
    output logic [       bfs_pkg::TAG_WIDTH-1:0] puf_rsp_tag_o,

    // second engine client
    input  logic                            stream_req_valid_i,
    output logic                            stream_req_ready_o,
    input  logic [                     1:0] stream_key_select_i,
    input  logic [bfs_pkg::BLOCK_WIDTH-1:0] stream_block_i,
    output logic                            stream_rsp_valid_o,
    output logic [bfs_pkg::BLOCK_WIDTH-1:0] stream_rsp_block_o,

    // observation
    output logic                            cmac_result_valid_o,
    output logic [bfs_pkg::BLOCK_WIDTH-1:0] cmac_result_block_o,
    output logic [bfs_pkg::BLOCK_WIDTH-1:0] chain_o,
    output logic [bfs_pkg::BLOCK_WIDTH-1:0] nonce_o,
    output logic                            busy_o,
    output logic                            tag_out_o
);

  bfs_pkg::cmac_req_t cmac_req;
  bfs_pkg::cmac_rsp_t cmac_rsp;
  bfs_pkg::cmac_req_t puf_req;
  bfs_pkg::cmac_rsp_t puf_rsp;

  logic cmac_aes_req_valid;
  logic cmac_aes_req_ready;
  bfs_pkg::aes_req_t cmac_aes_req;
  logic cmac_aes_rsp_valid;
  bfs_pkg::aes_rsp_t cmac_aes_rsp;
  bfs_pkg::aes_req_t stream_req;
  bfs_pkg::aes_rsp_t stream_rsp;

  logic aes_in_valid;
  logic aes_in_ready;
  logic [bfs_pkg::KEY_WIDTH-1:0] aes_key;
  logic [bfs_pkg::BLOCK_WIDTH-1:0] aes_block;
  logic aes_out_valid;
  logic [bfs_pkg::BLOCK_WIDTH-1:0] aes_out_block;

  assign cmac_req.msg = bfs_pkg::cmac_msg_e'(req_msg_i);
  assign cmac_req.nonce = req_nonce_i;
  assign cmac_req.device_id = req_device_id_i;
  assign cmac_req.level = bfs_pkg::level_e'(req_level_i);

  // the puf controller's request carries only the message
  assign puf_req.msg = bfs_pkg::cmac_msg_e'(puf_req_msg_i);
  assign puf_req.nonce = '0;
  assign puf_req.device_id = '0;
  assign puf_req.level = bfs_pkg::level_e'(0);

  bfs_cmac u_cmac (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (cmac_req),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (cmac_rsp),
      .puf_req_valid_i(puf_req_valid_i),
      .puf_req_ready_o(puf_req_ready_o),
      .puf_req_i      (puf_req),
      .puf_rsp_valid_o(puf_rsp_valid_o),
      .puf_rsp_o      (puf_rsp),
      .secret_i       (secret_i),
      .aes_req_valid_o(cmac_aes_req_valid),
      .aes_req_ready_i(cmac_aes_req_ready),
      .aes_req_o      (cmac_aes_req),
      .aes_rsp_valid_i(cmac_aes_rsp_valid),
      .aes_rsp_i      (cmac_aes_rsp)
  );

  assign rsp_msg_o = cmac_rsp.msg;
  assign rsp_tag_o = cmac_rsp.tag;
  assign puf_rsp_msg_o = puf_rsp.msg;
  assign puf_rsp_tag_o = puf_rsp.tag;

  assign stream_req.key_select = bfs_pkg::key_select_e'(stream_key_select_i);
  assign stream_req.block = stream_block_i;
  assign stream_rsp_block_o = stream_rsp.block;

  bfs_aes_arbiter u_arbiter (
      .clk                (clk),
      .rst_n              (rst_n),
      .client0_req_valid_i(cmac_aes_req_valid),
      .client0_req_ready_o(cmac_aes_req_ready),
      .client0_req_i      (cmac_aes_req),
      .client0_rsp_valid_o(cmac_aes_rsp_valid),
      .client0_rsp_o      (cmac_aes_rsp),
      .client1_req_valid_i(stream_req_valid_i),
      .client1_req_ready_o(stream_req_ready_o),
      .client1_req_i      (stream_req),
      .client1_rsp_valid_o(stream_rsp_valid_o),
      .client1_rsp_o      (stream_rsp),
      .test_key_i         (test_key_i),
      .scan_key_i         (scan_key_i),
      .session_key_i      (session_key_i),
      .puf_key_i          (puf_key_i),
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

  // subkey check of RFC 4493 section 4 and the clearing checks read the unit's flops
  assign cmac_result_valid_o = cmac_aes_rsp_valid;
  assign cmac_result_block_o = cmac_aes_rsp.block;
  assign chain_o = u_cmac.chain_q;
  assign nonce_o = u_cmac.nonce_q;
  assign busy_o = u_cmac.busy_q;
  assign tag_out_o = u_cmac.rsp_valid_q;

endmodule
