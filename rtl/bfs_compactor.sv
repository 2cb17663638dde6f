module bfs_compactor #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        mask_shift_i,
    input  logic [CFG.NUM_CHANNELS-1:0] mask_in_i,
    input  logic [  CFG.NUM_CHAINS-1:0] chains_i,
    output logic [CFG.NUM_CHANNELS-1:0] channels_o
);

  localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS;
  localparam int unsigned NUM_CHANNELS = CFG.NUM_CHANNELS;
  localparam int unsigned RATIO = NUM_CHAINS / NUM_CHANNELS;

  logic [NUM_CHAINS-1:0] mask_q;
  logic [NUM_CHAINS-1:0] observed;
  logic [NUM_CHANNELS-1:0][RATIO-1:0] column;
  logic [NUM_CHANNELS-1:0] fold;

  // x-mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (mask_shift_i) begin
      mask_q <= {mask_in_i, mask_q[NUM_CHAINS-1:NUM_CHANNELS]};
    end
  end

  // space compactor
  assign observed = chains_i & ~mask_q;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_fold
    for (genvar tick = 0; tick < RATIO; tick++) begin : g_column
      assign column[channel][tick] = observed[tick*NUM_CHANNELS+channel];
    end

    assign fold[channel] = ^column[channel];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channels_o <= '0;
    end else begin
      channels_o <= fold;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHAINS % NUM_CHANNELS == 0 && RATIO >= 2)
    else $fatal(1, "NUM_CHANNELS must divide NUM_CHAINS with a ratio of at least two");
  end

  mask_shift_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(mask_shift_i));

  mask_in_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) mask_shift_i |-> !$isunknown(mask_in_i));
`endif

endmodule
