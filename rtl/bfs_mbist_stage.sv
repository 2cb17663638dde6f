module bfs_mbist_stage #(
    parameter type data_t = bfs_pkg::mbist_cmd_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  data_t data_i,
    output data_t data_o
);

  data_t data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else begin
      data_q <= data_i;
    end
  end

  assign data_o = data_q;

endmodule
