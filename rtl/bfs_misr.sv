module bfs_misr #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear_i,
    input  logic                           step_i,
    input  logic [     CFG.NUM_CHAINS-1:0] chains_i,
    output logic [bfs_pkg::MISR_WIDTH-1:0] signature_o
);

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned MISR_WIDTH = bfs_pkg::MISR_WIDTH;
  localparam int unsigned FOLDS = NUM_CHAINS / MISR_WIDTH;
  localparam logic [MISR_WIDTH-1:0] RING_POLY = bfs_pkg::RING_POLY;

  logic [MISR_WIDTH-1:0][FOLDS-1:0] column;
  logic [MISR_WIDTH-1:0] fold;
  logic [MISR_WIDTH-1:0] misr_q;
  logic [MISR_WIDTH-1:0] misr_step;

  // chain j folds into bit j mod 64
  for (genvar position = 0; position < MISR_WIDTH; position++) begin : g_fold
    for (genvar slice = 0; slice < FOLDS; slice++) begin : g_column
      assign column[position][slice] = chains_i[slice*MISR_WIDTH+position];
    end

    assign fold[position] = ^column[position];
  end

  // one step of the ring polynomial without injection
  assign misr_step = {misr_q[MISR_WIDTH-2:0], 1'b0}
                   ^ (RING_POLY & {MISR_WIDTH{misr_q[MISR_WIDTH-1]}})
                   ^ fold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_q <= '0;
    end else if (clear_i) begin
      misr_q <= '0;
    end else if (step_i) begin
      misr_q <= misr_step;
    end
  end

  assign signature_o = misr_q;

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHAINS % MISR_WIDTH == 0)
    else $fatal(1, "NUM_CHAINS must be a multiple of the MISR width");
  end

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear_i, step_i}));

  chains_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) step_i && !clear_i |-> !$isunknown(
      chains_i
  ));
`endif

endmodule
