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

  localparam int unsigned TAP_WIDTH = $clog2(RING_WIDTH);
  localparam int unsigned TAPS = 3;
  localparam int unsigned BASE_MULTIPLIER = 35;

  typedef logic [TAPS-1:0][TAP_WIDTH-1:0] taps_t;

  // tap gaps (g1, g2, g3) summing to the ring width, each rotation class once,
  // so no chain repeats another one tick later
  function automatic taps_t [NUM_CHAINS-1:0] phase_taps();
    taps_t [NUM_CHAINS-1:0] table_taps;
    int unsigned chain;
    int unsigned base;
    table_taps = '0;
    chain = 0;
    for (int unsigned gap1 = 1; gap1 < RING_WIDTH; gap1++) begin
      for (int unsigned gap2 = 1; gap1 + gap2 < RING_WIDTH; gap2++) begin
        if (chain < NUM_CHAINS && gap1 < gap2 && gap1 < RING_WIDTH - gap1 - gap2 &&
            gap2 != RING_WIDTH - gap1 - gap2) begin
          base = (BASE_MULTIPLIER * chain) % RING_WIDTH;
          table_taps[chain][0] = TAP_WIDTH'(base);
          table_taps[chain][1] = TAP_WIDTH'((base + gap1) % RING_WIDTH);
          table_taps[chain][2] = TAP_WIDTH'((base + gap1 + gap2) % RING_WIDTH);
          chain++;
        end
      end
    end
    return table_taps;
  endfunction

  localparam taps_t [NUM_CHAINS-1:0] PHASE_TAPS = phase_taps();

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
    assign chains_o[chain] = ring_q[PHASE_TAPS[chain][0]]
                           ^ ring_q[PHASE_TAPS[chain][1]]
                           ^ ring_q[PHASE_TAPS[chain][2]];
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
