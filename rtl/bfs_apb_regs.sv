module bfs_apb_regs
  import bfs_pkg::*;
#(
    // the error-only slave has no configurable part
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG = CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        psel_i,
    input  logic                        penable_i,
    // every access ends in an error, so address, data and attributes are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        pwrite_i,
    input  logic [  APB_ADDR_WIDTH-1:0] paddr_i,
    input  logic [  APB_DATA_WIDTH-1:0] pwdata_i,
    input  logic [APB_DATA_WIDTH/8-1:0] pstrb_i,
    input  logic [                 2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        pready_o,
    output logic [  APB_DATA_WIDTH-1:0] prdata_o,
    output logic                        pslverr_o,
    output logic                        irq_o
);

  logic ready_q;

  // a setup phase, or an access phase left waiting by a reset, earns pready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= psel_i && !(penable_i && ready_q);
    end
  end

  assign pready_o = ready_q;
  assign pslverr_o = ready_q;
  assign prdata_o = '0;
  assign irq_o = 1'b0;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // one completion per transfer
  single_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) pready_o && penable_i |=> !pready_o);

  ready_in_transfer_a :
  assert property (@(posedge clk) disable iff (!rst_n) pready_o |-> $past(psel_i));
`endif

endmodule
