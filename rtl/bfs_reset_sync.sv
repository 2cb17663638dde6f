module bfs_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_no
);

  bfs_sync_cell #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_release (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (1'b1),
      .q_o  (rst_no)
  );

endmodule
