module bfs_phase_shifter #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic [bfs_pkg::RING_WIDTH-1:0] ring_i,
    output logic [     CFG.NUM_CHAINS-1:0] chains_o
);

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned RING_WIDTH = bfs_pkg::RING_WIDTH;

  localparam int unsigned TAP_WIDTH = $clog2(RING_WIDTH);
  localparam int unsigned TAPS = 3;
  localparam int unsigned BASE_MULTIPLIER = 35;

  // gap triples with g1 < g2, g1 < g3 and g2 != g3
  localparam int unsigned TRIPLES = 620;

  typedef logic [TAPS-1:0][TAP_WIDTH-1:0] taps_t;

  // tap gaps (g1, g2, g3) summing to the ring width, each rotation class once,
  // so no chain repeats another one tick later
  // runs only at elaboration, for a localparam, so no simulation reaches it
  // verilator coverage_off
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
  // verilator coverage_on

  localparam taps_t [NUM_CHAINS-1:0] PHASE_TAPS = phase_taps();

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_phase
    assign chains_o[chain] = ring_i[PHASE_TAPS[chain][0]]
                           ^ ring_i[PHASE_TAPS[chain][1]]
                           ^ ring_i[PHASE_TAPS[chain][2]];
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHAINS >= 1 && NUM_CHAINS <= TRIPLES)
    else $fatal(1, "NUM_CHAINS exceeds the tap triples of the phase shifter");
  end
`endif

endmodule
