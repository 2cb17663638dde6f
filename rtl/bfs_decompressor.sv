module bfs_decompressor #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear_i,
    input  logic                        step_i,
    input  logic [CFG.NUM_CHANNELS-1:0] inject_i,
    output logic [  CFG.NUM_CHAINS-1:0] chains_o
);

  localparam int unsigned NUM_CHANNELS = CFG.NUM_CHANNELS;
  localparam int unsigned RING_WIDTH = bfs_pkg::RING_WIDTH;
  localparam logic [RING_WIDTH-1:0] RING_POLY = bfs_pkg::RING_POLY;

  function automatic int unsigned inject_position(int unsigned channel);
    return (RING_WIDTH * channel) / NUM_CHANNELS;
  endfunction

  logic [RING_WIDTH-1:0] ring_q;
  logic [RING_WIDTH-1:0] injection;
  logic [RING_WIDTH-1:0] ring_step;

  // injectors
  always_comb begin
    injection = '0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      injection[inject_position(channel)] = injection[inject_position(channel)] ^ inject_i[channel];
    end
  end

  // ring step
  assign ring_step = {ring_q[RING_WIDTH-2:0], 1'b0}
                   ^ (RING_POLY & {RING_WIDTH{ring_q[RING_WIDTH-1]}})
                   ^ injection;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else if (clear_i) begin
      ring_q <= '0;
    end else if (step_i) begin
      ring_q <= ring_step;
    end
  end

  bfs_phase_shifter #(
      .CFG(CFG)
  ) u_phase_shifter (
      .ring_i  (ring_q),
      .chains_o(chains_o)
  );

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHANNELS >= 1 && NUM_CHANNELS <= RING_WIDTH)
    else $fatal(1, "NUM_CHANNELS must lie between 1 and the ring width");
  end

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear_i, step_i}));

  inject_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) step_i && !clear_i |-> !$isunknown(
      inject_i
  ));
`endif

endmodule
