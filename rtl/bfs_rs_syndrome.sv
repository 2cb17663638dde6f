module bfs_rs_syndrome #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start_i,
    input  logic                                                byte_valid_i,
    input  logic [bfs_pkg::GF_WIDTH-1:0]                        byte_i,
    input  logic                                                last_i,
    output logic [       2*CFG.RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] syndromes_o,
    output logic                                                done_o
);

  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam int unsigned NUM_SYNDROMES = 2 * CFG.RS_T;
  localparam logic [WIDTH-1:0] REDUCE = bfs_pkg::GF_POLY[WIDTH-1:0];

  // runs only at elaboration, for a localparam, so no simulation reaches it
  // verilator coverage_off
  function automatic logic [WIDTH-1:0] alpha_power(int unsigned exponent);
    logic [WIDTH-1:0] value;
    value = WIDTH'(1);
    for (int unsigned step = 0; step < exponent; step++) begin
      value = {value[WIDTH-2:0], 1'b0} ^ (REDUCE & {WIDTH{value[WIDTH-1]}});
    end
    return value;
  endfunction
  // verilator coverage_on

  logic [NUM_SYNDROMES-1:0][WIDTH-1:0] accumulator_q;
  logic [NUM_SYNDROMES-1:0][WIDTH-1:0] accumulator_next;
  logic [NUM_SYNDROMES-1:0][WIDTH-1:0] syndromes_q;
  logic                                done_q;
  logic                                active_q;

  // horner step, one root per lane
  for (genvar lane = 0; lane < NUM_SYNDROMES; lane++) begin : g_lane
    localparam logic [WIDTH-1:0] ROOT = alpha_power(lane + 1);

    logic [WIDTH-1:0] base;
    logic [WIDTH-1:0] scaled;

    assign base = start_i ? '0 : accumulator_q[lane];

    bfs_gf_mul u_scale (
        .a_i      (base),
        .b_i      (ROOT),
        .product_o(scaled)
    );

    assign accumulator_next[lane] = scaled ^ byte_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
    end else if (byte_valid_i) begin
      accumulator_q <= accumulator_next;
    end
  end

  // hand-off register, frees the accumulators for the next record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndromes_q <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= byte_valid_i && last_i;
      if (byte_valid_i && last_i) begin
        syndromes_q <= accumulator_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (byte_valid_i) begin
      active_q <= !last_i;
    end
  end

  assign syndromes_o = syndromes_q;
  assign done_o      = done_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(byte_valid_i));

  byte_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) byte_valid_i |-> !$isunknown(
      {start_i, last_i, byte_i}
  ));

  byte_in_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) byte_valid_i && !start_i |-> active_q)
  else $error("byte without a record start");

  record_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) byte_valid_i && start_i |-> !active_q)
  else $error("record started before the previous one ended");
`endif

endmodule
