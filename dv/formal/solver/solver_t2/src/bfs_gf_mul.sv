module bfs_gf_mul (
    input  logic [bfs_pkg::GF_WIDTH-1:0] a_i,
    input  logic [bfs_pkg::GF_WIDTH-1:0] b_i,
    output logic [bfs_pkg::GF_WIDTH-1:0] product_o
);

  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam logic [WIDTH-1:0] REDUCE = bfs_pkg::GF_POLY[WIDTH-1:0];

  logic [WIDTH-1:0] shifted[WIDTH];
  logic [WIDTH-1:0] sum;

  // a times x^i, reduced at each step
  always_comb begin
    shifted[0] = a_i;
    for (int unsigned i = 1; i < WIDTH; i++) begin
      shifted[i] = {shifted[i-1][WIDTH-2:0], 1'b0} ^ (REDUCE & {WIDTH{shifted[i-1][WIDTH-1]}});
    end
  end

  always_comb begin
    sum = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      sum = sum ^ (shifted[i] & {WIDTH{b_i[i]}});
    end
  end

  assign product_o = sum;

endmodule
