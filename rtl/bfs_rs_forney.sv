module bfs_rs_forney #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic start_i,
    input logic [$clog2(CFG.RS_T+1)-1:0] lambda_degree_i,
    input logic omega_below_i,
    input logic valid_i,
    input logic [$clog2(bfs_pkg::record_bytes(CFG)/bfs_pkg::RS_CHIEN_POSITIONS+1)-1:0] group_i,
    input logic last_i,
    input logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0] root_i,
    input logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] omega_value_i,
    input logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] odd_value_i,
    output logic error_valid_o,
    output logic [$clog2(
bfs_pkg::record_bytes(CFG)/bfs_pkg::RS_CHIEN_POSITIONS+1
)-1:0] error_group_o,
    output logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] error_o,
    output logic decision_valid_o,
    output logic correctable_o
);

  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam int unsigned POSITIONS = bfs_pkg::RS_CHIEN_POSITIONS;
  localparam int unsigned RECORD_BYTES = bfs_pkg::record_bytes(CFG);
  localparam int unsigned GROUP_WIDTH = unsigned'($clog2(RECORD_BYTES / POSITIONS + 1));
  localparam int unsigned DEGREE_WIDTH = unsigned'($clog2(CFG.RS_T + 1));
  localparam int unsigned COUNT_WIDTH = unsigned'($clog2(RECORD_BYTES + 1));

  logic [DEGREE_WIDTH-1:0]            degree_q;
  logic                               below_q;
  logic [ COUNT_WIDTH-1:0]            count_q;
  logic                               valid_q;
  logic [ GROUP_WIDTH-1:0]            group_q;
  logic                               last_q;
  logic [   POSITIONS-1:0]            root_q;
  logic [   POSITIONS-1:0][WIDTH-1:0] omega_value_q;
  logic [   POSITIONS-1:0][WIDTH-1:0] inverse;
  logic [   POSITIONS-1:0][WIDTH-1:0] inverse_q;
  logic [   POSITIONS-1:0][WIDTH-1:0] product;
  logic [ COUNT_WIDTH-1:0]            count_next;
  logic                               error_valid_q;
  logic [ GROUP_WIDTH-1:0]            error_group_q;
  logic [   POSITIONS-1:0][WIDTH-1:0] error_q;
  logic                               decision_valid_q;
  logic                               correctable_q;

  // With first root alpha^1 the error value is omega(x) / lambda'(x) at x = X^-1. Lambda' is
  // the odd part of lambda divided by x, so x omega(x) / lambda_odd(x) is used instead.
  for (genvar position = 0; position < POSITIONS; position++) begin : g_position
    bfs_gf_inv u_inverse (
        .value_i  (odd_value_i[position]),
        .inverse_o(inverse[position])
    );

    bfs_gf_mul u_value (
        .a_i      (omega_value_q[position]),
        .b_i      (inverse_q[position]),
        .product_o(product[position])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      degree_q <= '0;
      below_q  <= 1'b0;
    end else if (start_i) begin
      degree_q <= lambda_degree_i;
      below_q  <= omega_below_i;
    end
  end

  // inverse stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= 1'b0;
      group_q       <= '0;
      last_q        <= 1'b0;
      root_q        <= '0;
      omega_value_q <= '0;
      inverse_q     <= '0;
    end else begin
      valid_q       <= valid_i;
      group_q       <= group_i;
      last_q        <= valid_i && last_i;
      root_q        <= valid_i ? root_i : '0;
      omega_value_q <= omega_value_i;
      inverse_q     <= inverse;
    end
  end

  // root count
  always_comb begin
    count_next = count_q;
    for (int unsigned position = 0; position < POSITIONS; position++) begin
      count_next = count_next + COUNT_WIDTH'(root_q[position]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= '0;
    end else if (valid_q) begin
      count_q <= count_next;
    end
  end

  // error value stage and decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q    <= 1'b0;
      error_group_q    <= '0;
      error_q          <= '0;
      decision_valid_q <= 1'b0;
      correctable_q    <= 1'b0;
    end else begin
      error_valid_q    <= valid_q;
      error_group_q    <= group_q;
      decision_valid_q <= last_q;
      for (int unsigned position = 0; position < POSITIONS; position++) begin
        error_q[position] <= root_q[position] ? product[position] : '0;
      end
      if (last_q) begin
        correctable_q <= below_q && (count_next == COUNT_WIDTH'(degree_q));
      end
    end
  end

  assign error_valid_o    = error_valid_q;
  assign error_group_o    = error_group_q;
  assign error_o          = error_q;
  assign decision_valid_o = decision_valid_q;
  assign correctable_o    = correctable_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !valid_i && !valid_q)
  else $error("forney started during a search");

  decision_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid_q |-> error_valid_q)
  else $error("decision without its last error group");

  // roots in the data bytes of the record under search
  logic [POSITIONS-1:0] data_position;
  logic                 data_root;
  logic                 data_root_q;
  logic                 roots_match;

  always_comb begin
    for (int unsigned position = 0; position < POSITIONS; position++) begin
      data_position[position] = int'(group_q) * POSITIONS + position < bfs_pkg::RECORD_DATA_BYTES;
    end
  end

  assign data_root   = data_root_q || |(root_q & data_position);
  assign roots_match = count_next == COUNT_WIDTH'(degree_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_root_q <= 1'b0;
    end else if (start_i) begin
      data_root_q <= 1'b0;
    end else if (valid_q) begin
      data_root_q <= data_root;
    end
  end

  // record outcomes
  cp_record_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_q && below_q && roots_match && degree_q == '0);
  cp_record_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_q && below_q && roots_match && degree_q != '0
      && degree_q != DEGREE_WIDTH'(CFG.RS_T));
  cp_record_corrected_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_q && below_q && roots_match
      && degree_q == DEGREE_WIDTH'(CFG.RS_T));
  cp_record_parity_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_q && below_q && roots_match && degree_q != '0 && !data_root);
  cp_record_root_count :
  cover property (@(posedge clk) disable iff (!rst_n) last_q && !roots_match);
  cp_record_omega_degree :
  cover property (@(posedge clk) disable iff (!rst_n) last_q && !below_q && roots_match);
`endif

endmodule
