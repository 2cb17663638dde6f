module bfs_cdc_handshake_tb #(
    parameter int unsigned PAYLOAD_WIDTH = 32
) (
    input  logic                     src_clk,
    input  logic                     src_rst_n,
    input  logic                     src_valid,
    output logic                     src_ready,
    input  logic [PAYLOAD_WIDTH-1:0] src_payload,
    input  logic                     dst_clk,
    input  logic                     dst_rst_n,
    input  logic                     dst_accept,
    output logic                     dst_valid,
    output logic [PAYLOAD_WIDTH-1:0] dst_payload,
    output logic                     dst_dropped
);

  bfs_cdc_handshake #(
      .payload_t(logic [PAYLOAD_WIDTH-1:0])
  ) u_crossing (
      .src_clk(src_clk),
      .src_rst_n(src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_payload_i(src_payload),
      .dst_clk(dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_accept_i(dst_accept),
      .dst_valid_o(dst_valid),
      .dst_payload_o(dst_payload),
      .dst_dropped_o(dst_dropped)
  );

endmodule
