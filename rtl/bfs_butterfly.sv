module bfs_butterfly #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT,
    // stages below this one sit in front of the register, the rest behind it
    parameter int unsigned REGISTER_STAGE = bfs_pkg::butterfly_stages(CFG) / 2,
    localparam int unsigned CONTROL_BITS = bfs_pkg::butterfly_bits(CFG)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [CFG.NUM_CHAINS-1:0] data_i,
    input  logic [  CONTROL_BITS-1:0] control_i,
    output logic [CFG.NUM_CHAINS-1:0] data_o
);

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned STAGES = bfs_pkg::butterfly_stages(CFG);
  localparam int unsigned SWITCHES = NUM_CHAINS / 2;

  // lower index of switch k in stage s: k with a zero inserted at bit s
  // runs only at elaboration, for a generate index, so no simulation reaches it
  // verilator coverage_off
  function automatic int unsigned lower_index(int unsigned stage, int unsigned switch_index);
    int unsigned low_mask;
    low_mask = (1 << stage) - 1;
    return ((switch_index >> stage) << (stage + 1)) | (switch_index & low_mask);
  endfunction
  // verilator coverage_on

  logic [STAGES:0][NUM_CHAINS-1:0] level;
  logic [STAGES-1:0][NUM_CHAINS-1:0] stage_in;
  logic [NUM_CHAINS-1:0] held_q;

  assign level[0] = data_i;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    if (stage == REGISTER_STAGE) begin : g_held
      assign stage_in[stage] = held_q;
    end else begin : g_direct
      assign stage_in[stage] = level[stage];
    end

    for (genvar switch_index = 0; switch_index < SWITCHES; switch_index++) begin : g_switch
      localparam int unsigned LOW = lower_index(stage, switch_index);
      localparam int unsigned HIGH = LOW + (1 << stage);
      logic swap;

      assign swap = control_i[stage*SWITCHES+switch_index];
      assign level[stage+1][LOW] = swap ? stage_in[stage][HIGH] : stage_in[stage][LOW];
      assign level[stage+1][HIGH] = swap ? stage_in[stage][LOW] : stage_in[stage][HIGH];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= level[REGISTER_STAGE];
    end
  end

  if (REGISTER_STAGE == STAGES) begin : g_output_held
    assign data_o = held_q;
  end else begin : g_output_direct
    assign data_o = level[STAGES];
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHAINS >= 2 && (1 << STAGES) == NUM_CHAINS)
    else $fatal(1, "the butterfly needs a power-of-two chain count");
    assert (REGISTER_STAGE <= STAGES)
    else $fatal(1, "the butterfly register must sit inside the network");
  end

  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // a permutation keeps the number of ones on both sides of the register
  front_weight_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      level[REGISTER_STAGE]
  ) == $countones(
      data_i
  ));

  back_weight_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(data_o) == $countones(held_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
