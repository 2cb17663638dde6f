module bfs_rs_chien #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic start_i,
    input logic [CFG.RS_T:0][bfs_pkg::GF_WIDTH-1:0] lambda_i,
    input logic [CFG.RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] omega_i,
    output logic valid_o,
    output logic [$clog2(bfs_pkg::record_bytes(CFG)/bfs_pkg::RS_CHIEN_POSITIONS+1)-1:0] group_o,
    output logic last_o,
    output logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0] root_o,
    output logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] omega_value_o,
    output logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] odd_value_o
);

  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam int unsigned ORDER = (1 << WIDTH) - 1;
  localparam logic [WIDTH-1:0] REDUCE = bfs_pkg::GF_POLY[WIDTH-1:0];
  localparam int unsigned T = CFG.RS_T;
  localparam int unsigned RECORD_BYTES = bfs_pkg::record_bytes(CFG);
  localparam int unsigned POSITIONS = bfs_pkg::RS_CHIEN_POSITIONS;
  localparam int unsigned GROUPS = (RECORD_BYTES + POSITIONS - 1) / POSITIONS;
  localparam int unsigned GROUP_WIDTH = unsigned'($clog2(RECORD_BYTES / POSITIONS + 1));
  // record byte b is the coefficient of x^(n-1-b), so its locator inverse is alpha^(b - n + 1)
  localparam int unsigned FIRST_EXPONENT = (ORDER - (RECORD_BYTES - 1)) % ORDER;

  function automatic logic [WIDTH-1:0] alpha_power(int unsigned exponent);
    logic [WIDTH-1:0] value;
    value = WIDTH'(1);
    for (int unsigned step = 0; step < exponent % ORDER; step++) begin
      value = {value[WIDTH-2:0], 1'b0} ^ (REDUCE & {WIDTH{value[WIDTH-1]}});
    end
    return value;
  endfunction

  logic                                             active_q;
  logic [GROUP_WIDTH-1:0]                           group_q;
  logic [            T:0][    WIDTH-1:0]            lambda_term_q;
  logic [          T-1:0][    WIDTH-1:0]            omega_term_q;
  logic [            T:0][    WIDTH-1:0]            lambda_start;
  logic [          T-1:0][    WIDTH-1:0]            omega_start;
  logic [            T:0][    WIDTH-1:0]            lambda_stepped;
  logic [          T-1:0][    WIDTH-1:0]            omega_stepped;
  logic [            T:0][POSITIONS-1:0][WIDTH-1:0] lambda_product;
  logic [          T-1:0][POSITIONS-1:0][WIDTH-1:0] omega_product;
  logic [  POSITIONS-1:0][    WIDTH-1:0]            lambda_value;
  logic [  POSITIONS-1:0][    WIDTH-1:0]            odd_value;
  logic [  POSITIONS-1:0][    WIDTH-1:0]            omega_value;
  logic [  POSITIONS-1:0]                           position_valid;
  logic                                             valid_q;
  logic [GROUP_WIDTH-1:0]                           group_out_q;
  logic                                             last_q;
  logic [  POSITIONS-1:0]                           root_q;
  logic [  POSITIONS-1:0][    WIDTH-1:0]            omega_value_q;
  logic [  POSITIONS-1:0][    WIDTH-1:0]            odd_value_q;

  // lambda terms, lambda_j x^j at the first position of the group
  for (genvar j = 0; j <= T; j++) begin : g_lambda
    bfs_gf_mul u_start (
        .a_i      (lambda_i[j]),
        .b_i      (alpha_power(j * FIRST_EXPONENT)),
        .product_o(lambda_start[j])
    );

    bfs_gf_mul u_step (
        .a_i      (lambda_term_q[j]),
        .b_i      (alpha_power(j * POSITIONS)),
        .product_o(lambda_stepped[j])
    );

    for (genvar position = 0; position < POSITIONS; position++) begin : g_position
      bfs_gf_mul u_term (
          .a_i      (lambda_term_q[j]),
          .b_i      (alpha_power(j * position)),
          .product_o(lambda_product[j][position])
      );
    end
  end

  // omega terms carry one more power of x, so their sum is x omega(x)
  for (genvar k = 0; k < T; k++) begin : g_omega
    bfs_gf_mul u_start (
        .a_i      (omega_i[k]),
        .b_i      (alpha_power((k + 1) * FIRST_EXPONENT)),
        .product_o(omega_start[k])
    );

    bfs_gf_mul u_step (
        .a_i      (omega_term_q[k]),
        .b_i      (alpha_power((k + 1) * POSITIONS)),
        .product_o(omega_stepped[k])
    );

    for (genvar position = 0; position < POSITIONS; position++) begin : g_position
      bfs_gf_mul u_term (
          .a_i      (omega_term_q[k]),
          .b_i      (alpha_power((k + 1) * position)),
          .product_o(omega_product[k][position])
      );
    end
  end

  // sums per position
  always_comb begin
    for (int unsigned position = 0; position < POSITIONS; position++) begin
      lambda_value[position] = '0;
      odd_value[position]    = '0;
      omega_value[position]  = '0;
      for (int unsigned j = 0; j <= T; j++) begin
        lambda_value[position] = lambda_value[position] ^ lambda_product[j][position];
        if (j % 2 == 1) begin
          odd_value[position] = odd_value[position] ^ lambda_product[j][position];
        end
      end
      for (int unsigned k = 0; k < T; k++) begin
        omega_value[position] = omega_value[position] ^ omega_product[k][position];
      end
      position_valid[position] = int'(group_q) * POSITIONS + position < RECORD_BYTES;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      group_q       <= '0;
      lambda_term_q <= '0;
      omega_term_q  <= '0;
    end else if (start_i) begin
      active_q      <= 1'b1;
      group_q       <= '0;
      lambda_term_q <= lambda_start;
      omega_term_q  <= omega_start;
    end else if (active_q) begin
      active_q      <= group_q != GROUP_WIDTH'(GROUPS - 1);
      group_q       <= group_q + 1'b1;
      lambda_term_q <= lambda_stepped;
      omega_term_q  <= omega_stepped;
    end
  end

  // evaluation register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= 1'b0;
      group_out_q   <= '0;
      last_q        <= 1'b0;
      root_q        <= '0;
      omega_value_q <= '0;
      odd_value_q   <= '0;
    end else begin
      valid_q     <= active_q;
      group_out_q <= group_q;
      last_q      <= active_q && group_q == GROUP_WIDTH'(GROUPS - 1);
      for (int unsigned position = 0; position < POSITIONS; position++) begin
        root_q[position] <= active_q && position_valid[position] && lambda_value[position] == '0;
      end
      omega_value_q <= omega_value;
      odd_value_q   <= odd_value;
    end
  end
  assign valid_o       = valid_q;
  assign group_o       = group_out_q;
  assign last_o        = last_q;
  assign root_o        = root_q;
  assign omega_value_o = omega_value_q;
  assign odd_value_o   = odd_value_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !active_q)
  else $error("chien search started while busy");

  group_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> int'(group_out_q) < int'(GROUPS));
`endif

endmodule
