// Behavioural daisy chain of wrapper instruction registers, from the wrapper serial port rules of
// the interface specification. The fault inputs break single wrappers: an update stage bit stuck
// at one, a wrapper left out of the chain, a reset net that never reaches the WIR.
module bfs_wir_chain_model
  import bfs_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4
) (
    input  logic                                clk,
    input  logic                                wsp_wrstn,
    input  logic                                wsp_select_wir,
    input  logic                                wsp_shift,
    input  logic                                wsp_capture,
    input  logic                                wsp_update,
    input  logic                                wsp_si,
    output logic                                wsp_so,
    // faults
    input  logic [NUM_CORES-1:0][WIR_WIDTH-1:0] stuck_update,
    input  logic [NUM_CORES-1:0]                skipped,
    input  logic [NUM_CORES-1:0]                reset_broken,
    // instructions in force
    output logic [NUM_CORES-1:0][WIR_WIDTH-1:0] codes
);

  logic [NUM_CORES-1:0][WIR_WIDTH-1:0] shift_q;
  logic [NUM_CORES-1:0][WIR_WIDTH-1:0] update_q;
  logic [NUM_CORES:0] serial;

  assign serial[0] = wsp_si;

  for (genvar k = 0; k < NUM_CORES; k++) begin : g_wrapper
    logic wrstn;

    assign wrstn = wsp_wrstn || reset_broken[k];
    assign serial[k+1] = skipped[k] ? serial[k] : shift_q[k][0];
    assign codes[k] = update_q[k] | stuck_update[k];

    always_ff @(posedge clk or negedge wrstn) begin
      if (!wrstn) begin
        shift_q[k]  <= '0;
        update_q[k] <= '0;
      end else if (wsp_select_wir) begin
        if (wsp_shift) shift_q[k] <= {serial[k], shift_q[k][WIR_WIDTH-1:1]};
        else if (wsp_capture) shift_q[k] <= codes[k];
        else if (wsp_update) update_q[k] <= shift_q[k];
      end
    end
  end

  assign wsp_so = serial[NUM_CORES];

endmodule
