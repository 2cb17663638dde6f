module bfs_rs_encoder #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start_i,
    input  logic                                                clear_i,
    input  logic                                                valid_i,
    input  logic [bfs_pkg::GF_WIDTH-1:0]                        byte_i,
    output logic                                                done_o,
    output logic [       2*CFG.RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] parity_o
);

  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam int unsigned PARITY_BYTES = 2 * CFG.RS_T;
  localparam int unsigned DATA_BYTES = bfs_pkg::RECORD_DATA_BYTES;
  localparam int unsigned COUNT_WIDTH = unsigned'($clog2(DATA_BYTES));
  localparam logic [WIDTH-1:0] REDUCE = bfs_pkg::GF_POLY[WIDTH-1:0];

  typedef logic [PARITY_BYTES:0][WIDTH-1:0] generator_t;
  typedef logic [WIDTH-1:0][WIDTH-1:0] columns_t;

  // run only at elaboration, for localparams, so no simulation reaches them
  // verilator coverage_off
  function automatic logic [WIDTH-1:0] times_alpha(logic [WIDTH-1:0] value);
    return {value[WIDTH-2:0], 1'b0} ^ (REDUCE & {WIDTH{value[WIDTH-1]}});
  endfunction

  function automatic logic [WIDTH-1:0] multiply(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b);
    logic [WIDTH-1:0] shifted;
    logic [WIDTH-1:0] sum;
    shifted = a;
    sum = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (b[i]) sum = sum ^ shifted;
      shifted = times_alpha(shifted);
    end
    return sum;
  endfunction

  // coefficient k of prod (x + alpha^i), i = 1 .. 2T, coefficient 2T is one
  function automatic generator_t generator_poly();
    generator_t poly;
    logic [WIDTH-1:0] root;
    poly = '0;
    poly[0] = WIDTH'(1);
    root = WIDTH'(1);
    for (int unsigned i = 1; i <= PARITY_BYTES; i++) begin
      root = times_alpha(root);
      for (int unsigned k = i; k > 0; k--) begin
        poly[k] = poly[k-1] ^ multiply(poly[k], root);
      end
      poly[0] = multiply(poly[0], root);
    end
    return poly;
  endfunction

  // column j is the constant times alpha^j
  function automatic columns_t constant_columns(logic [WIDTH-1:0] value);
    columns_t columns;
    columns[0] = value;
    for (int unsigned j = 1; j < WIDTH; j++) begin
      columns[j] = times_alpha(columns[j-1]);
    end
    return columns;
  endfunction
  // verilator coverage_on

  localparam generator_t GENERATOR = generator_poly();

  logic [PARITY_BYTES-1:0][WIDTH-1:0] remainder_q;
  logic [PARITY_BYTES-1:0][WIDTH-1:0] remainder_next;
  logic [PARITY_BYTES-1:0][WIDTH-1:0] base;
  logic [PARITY_BYTES-1:0][WIDTH-1:0] product;
  logic [       WIDTH-1:0]            feedback;
  logic [ COUNT_WIDTH-1:0]            count_q;
  logic                               active_q;
  logic                               done_q;
  logic                               last;

  // remainder_q[i] is the coefficient of x^i, parity byte 2T - 1 - i
  assign base     = start_i ? '0 : remainder_q;
  assign feedback = byte_i ^ base[PARITY_BYTES-1];

  // constant multipliers by the generator coefficients
  for (genvar k = 0; k < PARITY_BYTES; k++) begin : g_tap
    localparam columns_t COLUMNS = constant_columns(GENERATOR[k]);

    logic [WIDTH-1:0] sum;

    always_comb begin
      sum = '0;
      for (int unsigned j = 0; j < WIDTH; j++) begin
        sum = sum ^ (COLUMNS[j] & {WIDTH{feedback[j]}});
      end
    end

    assign product[k] = sum;
  end

  always_comb begin
    remainder_next[0] = product[0];
    for (int unsigned i = 1; i < PARITY_BYTES; i++) begin
      remainder_next[i] = base[i-1] ^ product[i];
    end
  end

  // a clear wins over a byte or a start in the same cycle and ends the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
    end else if (clear_i) begin
      remainder_q <= '0;
    end else if (valid_i) begin
      remainder_q <= remainder_next;
    end else if (start_i) begin
      remainder_q <= '0;
    end
  end

  // byte count of the record
  assign last = valid_i && count_q == COUNT_WIDTH'(DATA_BYTES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= valid_i && (start_i ? 1'b0 : last) && !clear_i;
      if (clear_i) begin
        count_q  <= '0;
        active_q <= 1'b0;
      end else if (start_i && valid_i) begin
        count_q  <= COUNT_WIDTH'(1);
        active_q <= 1'b1;
      end else if (start_i) begin
        count_q  <= '0;
        active_q <= 1'b1;
      end else if (valid_i) begin
        count_q  <= count_q + 1'b1;
        active_q <= !last;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < PARITY_BYTES; i++) begin
      parity_o[i] = remainder_q[PARITY_BYTES-1-i];
    end
  end

  assign done_o = done_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  inputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start_i, valid_i, clear_i}));
  byte_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> !$isunknown(byte_i));
  byte_in_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i && !start_i |-> active_q)
  else $error("data byte outside a record");

  cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_i |=> remainder_q == '0 && !active_q && !done_o)
  else $error("parity left after a clear");

  cp_clear_in_record :
  cover property (@(posedge clk) disable iff (!rst_n) clear_i && active_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
