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

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned NUM_CHANNELS = CFG.NUM_CHANNELS;
  localparam int unsigned RING_WIDTH = bfs_pkg::RING_WIDTH;
  localparam logic [RING_WIDTH-1:0] RING_POLY = bfs_pkg::RING_POLY;

  // phase shifter taps of chain j: a = j mod 64, b = a + 5 + 6k, d = a + 23 + 10k, k = j / 64
  localparam int unsigned TAP_B_OFFSET = 5;
  localparam int unsigned TAP_B_STRIDE = 6;
  localparam int unsigned TAP_D_OFFSET = 23;
  localparam int unsigned TAP_D_STRIDE = 10;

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

  // phase shifter
  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_phase
    localparam int unsigned K = chain / RING_WIDTH;
    localparam int unsigned TAP_A = chain % RING_WIDTH;
    localparam int unsigned TAP_B = (TAP_A + TAP_B_OFFSET + TAP_B_STRIDE * K) % RING_WIDTH;
    localparam int unsigned TAP_D = (TAP_A + TAP_D_OFFSET + TAP_D_STRIDE * K) % RING_WIDTH;

    assign chains_o[chain] = ring_q[TAP_A] ^ ring_q[TAP_B] ^ ring_q[TAP_D];
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHANNELS >= 1 && NUM_CHANNELS <= RING_WIDTH)
    else $fatal(1, "NUM_CHANNELS must lie between 1 and the ring width");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear_i, step_i}));
  assert property (@(posedge clk) disable iff (!rst_n) step_i && !clear_i |-> !$isunknown(
      inject_i
  ));
`endif

endmodule
