module bfs_scrambler #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          load_i,
    input  logic [2*CFG.NUM_CHANNELS-1:0] key_i,
    input  logic                          clear_i,
    input  logic [  CFG.NUM_CHANNELS-1:0] scan_in_i,
    output logic [  CFG.NUM_CHANNELS-1:0] scan_in_o,
    input  logic                          out_enable_i,
    input  logic [  CFG.NUM_CHANNELS-1:0] scan_out_i,
    output logic [  CFG.NUM_CHANNELS-1:0] scan_out_o
);

  localparam int unsigned NUM_CHANNELS = CFG.NUM_CHANNELS;

  // keystream of the tick in flight, in-half below the out-half
  logic [2*NUM_CHANNELS-1:0] key_q;
  logic [  NUM_CHANNELS-1:0] in_key;
  logic [  NUM_CHANNELS-1:0] out_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= '0;
    end else if (clear_i) begin
      key_q <= '0;
    end else if (load_i) begin
      key_q <= key_i;
    end
  end

  assign in_key = key_q[NUM_CHANNELS-1:0];
  assign out_key = key_q[2*NUM_CHANNELS-1:NUM_CHANNELS];

  // a tick without output data still consumes its out-half and leaves zero
  assign scan_in_o = scan_in_i ^ in_key;
  assign scan_out_o = out_enable_i ? (scan_out_i ^ out_key) : '0;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  closed_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(clear_i) |-> key_q == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
