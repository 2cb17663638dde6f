module bfs_wrapped_core
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned NUM_CHAINS = CFG.NUM_CHAINS / CFG.NUM_CORES,
    parameter int unsigned CHAIN_LENGTH = 32,
    localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // wrapper serial port and override
    input  logic                  wsp_wrstn,
    input  logic                  wsp_select_wir,
    input  logic                  wsp_shift,
    input  logic                  wsp_capture,
    input  logic                  wsp_update,
    input  logic                  wsp_si,
    output logic                  wsp_so,
    input  logic                  core_wrap_flush,
    // parallel port
    input  logic                  scan_enable,
    input  logic [    GROUPS-1:0] clock_enable,
    input  logic [NUM_CHAINS-1:0] chain_in,
    output logic [NUM_CHAINS-1:0] chain_out,
    input  logic                  quiesce_req,
    output logic                  quiesce_ack,
    // functional terminals
    input  logic                  mission_valid,
    output logic                  mission_ready,
    input  logic [          31:0] mission_data,
    input  logic                  secret_load,
    input  logic [         127:0] secret_data,
    output logic                  result_valid,
    output logic [          31:0] result
);

  localparam int unsigned WORD_WIDTH = 32;
  localparam int unsigned SECRET_WIDTH = 128;

  // terminals in the order of the core complex
  localparam int unsigned IN_MISSION_VALID = 0;
  localparam int unsigned IN_MISSION_DATA = 1;
  localparam int unsigned IN_SECRET_LOAD = IN_MISSION_DATA + WORD_WIDTH;
  localparam int unsigned IN_SECRET_DATA = IN_SECRET_LOAD + 1;
  localparam int unsigned NUM_INPUTS = IN_SECRET_DATA + SECRET_WIDTH;
  localparam int unsigned OUT_RESULT_VALID = 0;
  localparam int unsigned OUT_RESULT = 1;
  localparam int unsigned OUT_MISSION_READY = OUT_RESULT + WORD_WIDTH;
  localparam int unsigned NUM_OUTPUTS = OUT_MISSION_READY + 1;

  localparam logic [NUM_OUTPUTS-1:0] SAFE_VALUE = '0;
  localparam logic [NUM_INPUTS-1:0] SECRET_MASK = NUM_INPUTS'({SECRET_WIDTH{1'b1}}) << IN_SECRET_DATA;

  logic core_scan_enable;
  logic [GROUPS-1:0] core_clock_enable;
  logic [NUM_CHAINS-1:0] core_chain_in;
  logic [NUM_CHAINS-1:0] core_chain_out;
  logic [NUM_INPUTS-1:0] terminal_in;
  logic [NUM_OUTPUTS-1:0] terminal_out;
  logic [NUM_INPUTS-1:0] core_in;
  logic [NUM_OUTPUTS-1:0] core_out;

  assign terminal_in = {secret_data, secret_load, mission_data, mission_valid};
  assign mission_ready = terminal_out[OUT_MISSION_READY];
  assign result_valid = terminal_out[OUT_RESULT_VALID];
  assign result = terminal_out[OUT_RESULT+:WORD_WIDTH];

  bfs_wrapper #(
      .CFG        (CFG),
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_OUTPUTS(NUM_OUTPUTS),
      .SAFE_VALUE (SAFE_VALUE),
      .SECRET_MASK(SECRET_MASK)
  ) wrapper (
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
      .wpi_i              (chain_in),
      .wpo_o              (chain_out),
      .core_scan_enable_o (core_scan_enable),
      .core_clock_enable_o(core_clock_enable),
      .core_chain_in_o    (core_chain_in),
      .core_chain_out_i   (core_chain_out),
      .terminal_i         (terminal_in),
      .core_in_o          (core_in),
      .core_out_i         (core_out),
      .terminal_o         (terminal_out)
  );

  bfs_sample_core #(
      .NUM_CHAINS     (NUM_CHAINS),
      .CHAIN_LENGTH   (CHAIN_LENGTH),
      .CAPTURE_GROUPS (GROUPS),
      .FAULT_INJECTION(1'b0)
  ) core (
      .clk          (clk),
      .rst_n        (rst_n),
      .chain_in     (core_chain_in),
      .chain_out    (core_chain_out),
      .scan_enable  (core_scan_enable),
      .clock_enable (core_clock_enable),
      .quiesce_req  (quiesce_req),
      .quiesce_ack  (quiesce_ack),
      .mission_valid(core_in[IN_MISSION_VALID]),
      .mission_ready(core_out[OUT_MISSION_READY]),
      .mission_data (core_in[IN_MISSION_DATA+:WORD_WIDTH]),
      .secret_load  (core_in[IN_SECRET_LOAD]),
      .secret_data  (core_in[IN_SECRET_DATA+:SECRET_WIDTH]),
      .result_valid (core_out[OUT_RESULT_VALID]),
      .result       (core_out[OUT_RESULT+:WORD_WIDTH]),
      .stuck_mask   ('0),
      .stuck_value  ('0)
  );

endmodule
