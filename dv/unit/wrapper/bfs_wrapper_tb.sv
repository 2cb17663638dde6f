module bfs_wrapper_tb
  import bfs_pkg::*;
#(
`ifdef WRAPPER_POINT_ODD
    parameter int unsigned NUM_CHAINS = 4,
    parameter int unsigned NUM_INPUTS = 5,
    parameter int unsigned NUM_OUTPUTS = 3,
    parameter logic [NUM_OUTPUTS-1:0] SAFE_VALUE = 3'b101,
    parameter logic [NUM_INPUTS-1:0] SECRET_MASK = 5'b01010
`elsif WRAPPER_POINT_NARROW
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_INPUTS = 3,
    parameter int unsigned NUM_OUTPUTS = 2,
    parameter logic [NUM_OUTPUTS-1:0] SAFE_VALUE = 2'b10,
    parameter logic [NUM_INPUTS-1:0] SECRET_MASK = 3'b100
`else
    // the sample core: secret_data is inputs 34 to 161
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned NUM_INPUTS = 162,
    parameter int unsigned NUM_OUTPUTS = 34,
    parameter logic [NUM_OUTPUTS-1:0] SAFE_VALUE = '0,
    parameter logic [NUM_INPUTS-1:0] SECRET_MASK = {{128{1'b1}}, {34{1'b0}}}
`endif
) (
    input  logic                   clk,
    input  logic                   wsp_wrstn,
    input  logic                   wsp_select_wir,
    input  logic                   wsp_shift,
    input  logic                   wsp_capture,
    input  logic                   wsp_update,
    input  logic                   wsp_si,
    output logic                   wsp_so,
    input  logic                   core_wrap_flush,
    input  logic                   scan_enable,
    input  logic [            3:0] clock_enable,
    input  logic [ NUM_CHAINS-1:0] wpi,
    output logic [ NUM_CHAINS-1:0] wpo,
    output logic                   core_scan_enable,
    output logic [            3:0] core_clock_enable,
    output logic [ NUM_CHAINS-1:0] core_chain_in,
    input  logic [ NUM_CHAINS-1:0] core_chain_out,
    input  logic [ NUM_INPUTS-1:0] terminal_in,
    output logic [ NUM_INPUTS-1:0] core_in,
    input  logic [NUM_OUTPUTS-1:0] core_out,
    output logic [NUM_OUTPUTS-1:0] terminal_out
);

  bfs_wrapper #(
      .CFG        (CFG_DEFAULT),
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_OUTPUTS(NUM_OUTPUTS),
      .SAFE_VALUE (SAFE_VALUE),
      .SECRET_MASK(SECRET_MASK)
  ) u_wrapper (
      .clk                (clk),
      .wsp_wrstn          (wsp_wrstn),
      .wsp_select_wir     (wsp_select_wir),
      .wsp_shift          (wsp_shift),
      .wsp_capture        (wsp_capture),
      .wsp_update         (wsp_update),
      .wsp_si             (wsp_si),
      .wsp_so             (wsp_so),
      .core_wrap_flush    (core_wrap_flush),
      .scan_enable_i      (scan_enable),
      .clock_enable_i     (clock_enable),
      .wpi_i              (wpi),
      .wpo_o              (wpo),
      .core_scan_enable_o (core_scan_enable),
      .core_clock_enable_o(core_clock_enable),
      .core_chain_in_o    (core_chain_in),
      .core_chain_out_i   (core_chain_out),
      .terminal_i         (terminal_in),
      .core_in_o          (core_in),
      .core_out_i         (core_out),
      .terminal_o         (terminal_out)
  );

endmodule
