module tb_core_complex
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned CORE_CHAIN_LENGTH = 32,
    localparam int unsigned NUM_CHAINS = CFG.NUM_CHAINS,
    localparam int unsigned CAPTURE_GROUPS = CFG.CAPTURE_GROUPS
) (
    input  logic                                    clk,
    input  logic                                    core_rst_n,
    // block side
    input  logic [                  NUM_CHAINS-1:0] chain_in,
    output logic [                  NUM_CHAINS-1:0] chain_out,
    input  logic                                    core_scan_enable,
    input  logic [CAPTURE_GROUPS*CFG.NUM_CORES-1:0] core_clock_enable,
    input  logic                                    quiesce_req,
    output logic                                    quiesce_ack,
    input  logic                                    wsp_wrstn,
    input  logic                                    wsp_select_wir,
    input  logic                                    wsp_shift,
    input  logic                                    wsp_capture,
    input  logic                                    wsp_update,
    input  logic                                    wsp_si,
    output logic                                    wsp_so,
    input  logic                                    core_wrap_flush,
    // testbench mission side
    input  logic                                    mission_valid,
    output logic                                    mission_ready,
    input  logic [                            31:0] mission_data,
    input  logic                                    secret_load,
    input  logic [                           127:0] secret_data,
    output logic                                    result_valid,
    output logic [                            31:0] result,
    // faults
    input  logic [                  NUM_CHAINS-1:0] stuck_mask,
    input  logic [                  NUM_CHAINS-1:0] stuck_value,
    input  logic [                   MAX_CORES-1:0] wrap_reset_stuck,
    input  logic [                             1:0] wsp_so_stuck,
    input  logic [                   MAX_CORES-1:0] wrap_update_stuck,
    input  logic [                   MAX_CORES-1:0] wrap_skip,
    input  logic [                             1:0] ic_fault_kind,
    input  logic [                             2:0] ic_fault_link,
    input  logic [                             5:0] ic_fault_wire,
    input  logic [                             5:0] ic_fault_wire2,
    input  logic                                    ic_fault_value
);

  localparam int unsigned NUM_CORES = CFG.NUM_CORES;
  localparam int unsigned CORE_CHAINS = NUM_CHAINS / NUM_CORES;
  localparam int unsigned WORD_WIDTH = 32;
  localparam int unsigned SECRET_WIDTH = 128;

  // sample core terminals on its wrapper
  localparam int unsigned IN_MISSION_VALID = 0;
  localparam int unsigned IN_MISSION_DATA = 1;
  localparam int unsigned IN_SECRET_LOAD = IN_MISSION_DATA + WORD_WIDTH;
  localparam int unsigned IN_SECRET_DATA = IN_SECRET_LOAD + 1;
  localparam int unsigned NUM_INPUTS = IN_SECRET_DATA + SECRET_WIDTH;
  localparam int unsigned OUT_RESULT_VALID = 0;
  localparam int unsigned OUT_RESULT = 1;
  localparam int unsigned OUT_MISSION_READY = OUT_RESULT + WORD_WIDTH;
  localparam int unsigned NUM_OUTPUTS = OUT_MISSION_READY + 1;
  localparam int unsigned LINE_WIRES = OUT_MISSION_READY;

  localparam logic [NUM_OUTPUTS-1:0] SAFE_VALUE = '0;
  localparam logic [NUM_INPUTS-1:0] SECRET_MASK = NUM_INPUTS'({SECRET_WIDTH{1'b1}}) << IN_SECRET_DATA;

  typedef enum logic [1:0] {
    LINK_FAULT_NONE   = 2'd0,
    LINK_FAULT_STUCK  = 2'd1,
    LINK_FAULT_BRIDGE = 2'd2
  } link_fault_e;

  logic [NUM_CORES-1:0][NUM_INPUTS-1:0] terminal_in;
  logic [NUM_CORES-1:0][NUM_OUTPUTS-1:0] terminal_out;
  logic [NUM_CORES-1:0][LINE_WIRES-1:0] line;
  logic [NUM_CORES-1:0] wir_si;
  logic [NUM_CORES-1:0] wir_so;
  logic [NUM_CORES-1:0] core_quiesce_ack;
  logic [NUM_CORES-1:0] core_mission_ready;
  logic [NUM_CORES:0] daisy;

  // wir daisy chain, a skipped wrapper passing its input on
  assign daisy[0] = wsp_si;
  for (genvar k = 0; k < NUM_CORES; k++) begin : g_daisy
    assign wir_si[k]  = daisy[k];
    assign daisy[k+1] = wrap_skip[k] ? daisy[k] : wir_so[k];
  end
  assign wsp_so = wsp_so_stuck[1] ? wsp_so_stuck[0] : daisy[NUM_CORES];

  // line between the cores, with the interconnect fault on one link
  for (genvar k = 0; k < NUM_CORES; k++) begin : g_line
    always_comb begin
      line[k] = terminal_out[k][LINE_WIRES-1:0];
      if (ic_fault_link == 3'(k) && ic_fault_wire < 6'(LINE_WIRES)) begin
        unique case (link_fault_e'(ic_fault_kind))
          LINK_FAULT_STUCK: line[k][ic_fault_wire] = ic_fault_value;
          LINK_FAULT_BRIDGE: begin
            if (ic_fault_wire2 < 6'(LINE_WIRES)) begin
              line[k][ic_fault_wire] = terminal_out[k][ic_fault_wire] & terminal_out[k][ic_fault_wire2];
              line[k][ic_fault_wire2] = terminal_out[k][ic_fault_wire] & terminal_out[k][ic_fault_wire2];
            end
          end
          default: ;
        endcase
      end
    end
  end

  for (genvar k = 0; k < NUM_CORES; k++) begin : g_core
    logic wrstn;
    logic core_scan_enable_wrapped;
    logic [CAPTURE_GROUPS-1:0] core_clock_enable_wrapped;
    logic [CORE_CHAINS-1:0] core_chain_in;
    logic [CORE_CHAINS-1:0] core_chain_out;
    logic [NUM_INPUTS-1:0] core_in;
    logic [NUM_OUTPUTS-1:0] core_out;

    if (k == 0) begin : g_first
      assign terminal_in[k][LINE_WIRES-1:0] = {mission_data, mission_valid};
    end else begin : g_next
      assign terminal_in[k][LINE_WIRES-1:0] = line[k-1];
    end
    assign terminal_in[k][NUM_INPUTS-1:LINE_WIRES] = {secret_data, secret_load};
    assign wrstn = wsp_wrstn || wrap_reset_stuck[k];

    bfs_wrapper #(
        .CFG        (CFG),
        .NUM_CHAINS (CORE_CHAINS),
        .NUM_INPUTS (NUM_INPUTS),
        .NUM_OUTPUTS(NUM_OUTPUTS),
        .SAFE_VALUE (SAFE_VALUE),
        .SECRET_MASK(SECRET_MASK)
    ) wrapper (
        .clk                (clk),
        .wsp_wrstn          (wrstn),
        .wsp_select_wir     (wsp_select_wir),
        .wsp_shift          (wsp_shift),
        .wsp_capture        (wsp_capture),
        .wsp_update         (wsp_update),
        .wsp_si             (wir_si[k]),
        .wsp_so             (wir_so[k]),
        .core_wrap_flush    (core_wrap_flush),
        .scan_enable_i      (core_scan_enable),
        .clock_enable_i     (core_clock_enable[k*CAPTURE_GROUPS+:CAPTURE_GROUPS]),
        .wpi_i              (chain_in[k*CORE_CHAINS+:CORE_CHAINS]),
        .wpo_o              (chain_out[k*CORE_CHAINS+:CORE_CHAINS]),
        .core_scan_enable_o (core_scan_enable_wrapped),
        .core_clock_enable_o(core_clock_enable_wrapped),
        .core_chain_in_o    (core_chain_in),
        .core_chain_out_i   (core_chain_out),
        .terminal_i         (terminal_in[k]),
        .core_in_o          (core_in),
        .core_out_i         (core_out),
        .terminal_o         (terminal_out[k])
    );

    // The fault holds bit 0 of the update stage, so every instruction the wrapper decodes
    // has it set whatever was loaded or reset. The simulator takes a force on one bit of a
    // flop only from an event control, not from always_comb.
    always @(wrap_update_stuck[k]) begin
      if (wrap_update_stuck[k]) begin
        force wrapper.wir_update_q[0] = 1'b1;
      end else begin
        release wrapper.wir_update_q[0];
      end
    end

    bfs_sample_core #(
        .NUM_CHAINS     (CORE_CHAINS),
        .CHAIN_LENGTH   (CORE_CHAIN_LENGTH),
        .CAPTURE_GROUPS (CAPTURE_GROUPS),
        .FAULT_INJECTION(1'b1)
    ) core (
        .clk          (clk),
        .rst_n        (core_rst_n),
        .chain_in     (core_chain_in),
        .chain_out    (core_chain_out),
        .scan_enable  (core_scan_enable_wrapped),
        .clock_enable (core_clock_enable_wrapped),
        .quiesce_req  (quiesce_req),
        .quiesce_ack  (core_quiesce_ack[k]),
        .mission_valid(core_in[IN_MISSION_VALID]),
        .mission_ready(core_out[OUT_MISSION_READY]),
        .mission_data (core_in[IN_MISSION_DATA+:WORD_WIDTH]),
        .secret_load  (core_in[IN_SECRET_LOAD]),
        .secret_data  (core_in[IN_SECRET_DATA+:SECRET_WIDTH]),
        .result_valid (core_out[OUT_RESULT_VALID]),
        .result       (core_out[OUT_RESULT+:WORD_WIDTH]),
        .stuck_mask   (stuck_mask[k*CORE_CHAINS+:CORE_CHAINS]),
        .stuck_value  (stuck_value[k*CORE_CHAINS+:CORE_CHAINS])
    );

    assign core_mission_ready[k] = terminal_out[k][OUT_MISSION_READY];
  end

  assign quiesce_ack = &core_quiesce_ack;
  assign mission_ready = &core_mission_ready;
  assign result_valid = terminal_out[NUM_CORES-1][OUT_RESULT_VALID];
  assign result = terminal_out[NUM_CORES-1][OUT_RESULT+:WORD_WIDTH];

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHAINS % NUM_CORES == 0 && CORE_CHAINS % CAPTURE_GROUPS == 0)
    else $fatal(1, "block chains do not split into wrapper ranges of whole capture groups");
  end
`endif

endmodule
