module bfs_prpg #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           load_i,
    input  logic [bfs_pkg::PRPG_WIDTH-1:0] seed_i,
    input  logic                           step_i,
    output logic [     CFG.NUM_CHAINS-1:0] chains_o
);

  localparam int unsigned PRPG_WIDTH = bfs_pkg::PRPG_WIDTH;
  localparam logic [PRPG_WIDTH-1:0] RING_POLY = bfs_pkg::RING_POLY;

  logic [PRPG_WIDTH-1:0] prpg_q;
  logic [PRPG_WIDTH-1:0] prpg_step;

  // ring step without injection
  assign prpg_step = {prpg_q[PRPG_WIDTH-2:0], 1'b0}
                   ^ (RING_POLY & {PRPG_WIDTH{prpg_q[PRPG_WIDTH-1]}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prpg_q <= '0;
    end else if (load_i) begin
      prpg_q <= seed_i;
    end else if (step_i) begin
      prpg_q <= prpg_step;
    end
  end

  bfs_phase_shifter #(
      .CFG(CFG)
  ) u_phase_shifter (
      .ring_i  (prpg_q),
      .chains_o(chains_o)
  );

`ifndef SYNTHESIS
  initial begin
    assert (PRPG_WIDTH == bfs_pkg::RING_WIDTH)
    else $fatal(1, "the PRPG shares the ring width of the phase shifter");
  end

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({load_i, step_i}));

  seed_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> !$isunknown(seed_i));

  load_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> !step_i);
`endif

endmodule
