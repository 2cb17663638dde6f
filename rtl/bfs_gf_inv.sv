module bfs_gf_inv (
    input  logic [bfs_pkg::GF_WIDTH-1:0] value_i,
    output logic [bfs_pkg::GF_WIDTH-1:0] inverse_o
);

  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam int unsigned ORDER = (1 << WIDTH) - 1;
  localparam logic [WIDTH-1:0] REDUCE = bfs_pkg::GF_POLY[WIDTH-1:0];

  // walk the powers of alpha once, alpha^i and alpha^(255-i) are inverses
  // runs only at elaboration, for a localparam, so no simulation reaches it
  // verilator coverage_off
  function automatic logic [ORDER:0][WIDTH-1:0] inverse_table();
    logic [ORDER-1:0][WIDTH-1:0] power;
    logic [  ORDER:0][WIDTH-1:0] table_value;
    power[0] = WIDTH'(1);
    for (int unsigned i = 1; i < ORDER; i++) begin
      power[i] = {power[i-1][WIDTH-2:0], 1'b0} ^ (REDUCE & {WIDTH{power[i-1][WIDTH-1]}});
    end
    table_value = '0;
    for (int unsigned i = 0; i < ORDER; i++) begin
      table_value[power[i]] = power[(ORDER-i)%ORDER];
    end
    return table_value;
  endfunction
  // verilator coverage_on

  // zero maps to zero
  localparam logic [ORDER:0][WIDTH-1:0] INVERSE = inverse_table();

  assign inverse_o = INVERSE[value_i];

endmodule
