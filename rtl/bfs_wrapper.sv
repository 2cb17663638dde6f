module bfs_wrapper
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned NUM_INPUTS = 162,
    parameter int unsigned NUM_OUTPUTS = 34,
    parameter logic [NUM_OUTPUTS-1:0] SAFE_VALUE = '0,
    // sample core: mission_valid, mission_data, secret_load, then secret_data from input 34
    parameter logic [NUM_INPUTS-1:0] SECRET_MASK = {{128{1'b1}}, {34{1'b0}}},
    localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS
) (
    input  logic                   clk,
    // wrapper serial port
    input  logic                   wsp_wrstn,
    input  logic                   wsp_select_wir,
    input  logic                   wsp_shift,
    input  logic                   wsp_capture,
    input  logic                   wsp_update,
    input  logic                   wsp_si,
    output logic                   wsp_so,
    input  logic                   core_wrap_flush,
    // parallel port from the block
    input  logic                   scan_enable_i,
    input  logic [     GROUPS-1:0] clock_enable_i,
    input  logic [ NUM_CHAINS-1:0] wpi_i,
    output logic [ NUM_CHAINS-1:0] wpo_o,
    // core test port
    output logic                   core_scan_enable_o,
    output logic [     GROUPS-1:0] core_clock_enable_o,
    output logic [ NUM_CHAINS-1:0] core_chain_in_o,
    input  logic [ NUM_CHAINS-1:0] core_chain_out_i,
    // functional terminals
    input  logic [ NUM_INPUTS-1:0] terminal_i,
    output logic [ NUM_INPUTS-1:0] core_in_o,
    input  logic [NUM_OUTPUTS-1:0] core_out_i,
    output logic [NUM_OUTPUTS-1:0] terminal_o
);

  // boundary cells of a chain, and the index of its last cell, for cells at n mod NUM_CHAINS
  function automatic int unsigned cells_on_chain(int unsigned cells, int unsigned chain);
    return chain < cells ? (cells - 1 - chain) / NUM_CHAINS + 1 : 0;
  endfunction

  function automatic int unsigned last_cell(int unsigned cells, int unsigned chain);
    return chain + (cells_on_chain(cells, chain) - 1) * NUM_CHAINS;
  endfunction

  // instruction register
  logic [WIR_WIDTH-1:0] wir_shift_q;
  logic [WIR_WIDTH-1:0] wir_update_q;

  // decode
  wir_code_e instruction;
  logic run_bypass;
  logic run_intest;
  logic run_extest;
  logic run_safe;
  logic core_enabled;
  logic boundary_enabled;
  logic [GROUPS-1:0] boundary_enable;

  // boundary register
  logic [NUM_INPUTS-1:0] input_cell_q;
  logic [NUM_INPUTS-1:0] input_shift;
  logic [NUM_INPUTS-1:0] input_capture;
  logic [NUM_OUTPUTS-1:0] output_cell_q;
  logic [NUM_OUTPUTS-1:0] output_shift;
  logic [NUM_OUTPUTS-1:0] output_isolated;

  // wrapper chains
  logic [NUM_CHAINS-1:0] head;
  logic [NUM_CHAINS-1:0] junction;
  logic [NUM_CHAINS-1:0] tail;
  logic [NUM_CHAINS-1:0] bypass_q;

  // shift, capture and update
  always_ff @(posedge clk or negedge wsp_wrstn) begin
    if (!wsp_wrstn) begin
      wir_shift_q  <= WS_BYPASS;
      wir_update_q <= WS_BYPASS;
    end else if (wsp_select_wir) begin
      if (wsp_shift) begin
        wir_shift_q <= {wsp_si, wir_shift_q[WIR_WIDTH-1:1]};
      end else if (wsp_capture) begin
        wir_shift_q <= wir_update_q;
      end
      if (wsp_update) begin
        wir_update_q <= wir_shift_q;
      end
    end
  end

  assign wsp_so = wir_shift_q[0];

  // effective instruction, with the override and the reserved codes
  assign instruction = core_wrap_flush ? WP_INTEST : wir_code_e'(wir_update_q);

  always_comb begin
    run_bypass = 1'b0;
    run_intest = 1'b0;
    run_extest = 1'b0;
    run_safe   = 1'b0;
    case (instruction)
      WS_BYPASS: run_bypass = 1'b1;
      WP_INTEST: run_intest = 1'b1;
      WP_EXTEST: run_extest = 1'b1;
      default:   run_safe = 1'b1;
    endcase
  end

  assign core_enabled = run_bypass || run_intest;
  assign boundary_enabled = run_intest || run_extest;

  // clock enables
  assign core_scan_enable_o = scan_enable_i;
  assign core_clock_enable_o = core_enabled ? clock_enable_i : '0;
  assign boundary_enable = boundary_enabled ? clock_enable_i : '0;

  // functional terminals
  assign core_in_o = run_bypass ? terminal_i : input_cell_q;
  assign output_isolated = run_extest ? output_cell_q : SAFE_VALUE;
  assign terminal_o = run_bypass ? core_out_i : output_isolated;

  // chain junctions, each chain from wpi through input cells, core chain and output cells
  for (genvar i = 0; i < NUM_CHAINS; i++) begin : g_chain
    localparam int unsigned INPUT_CELLS = cells_on_chain(NUM_INPUTS, i);
    localparam int unsigned OUTPUT_CELLS = cells_on_chain(NUM_OUTPUTS, i);

    if (INPUT_CELLS > 0) begin : g_head_cell
      assign head[i] = input_cell_q[last_cell(NUM_INPUTS, i)];
    end else begin : g_head_port
      assign head[i] = wpi_i[i];
    end

    assign core_chain_in_o[i] = run_intest && head[i];
    assign junction[i] = run_intest ? core_chain_out_i[i] : head[i];

    // without a boundary cell the chain is empty in WP_EXTEST
    if (OUTPUT_CELLS > 0) begin : g_tail_cell
      assign tail[i] = output_cell_q[last_cell(NUM_OUTPUTS, i)];
    end else if (INPUT_CELLS > 0) begin : g_tail_input
      assign tail[i] = junction[i];
    end else begin : g_tail_core
      assign tail[i] = run_intest && junction[i];
    end

    assign wpo_o[i] = boundary_enabled ? tail[i] : run_safe && bypass_q[i];
  end

  // input cells
  for (genvar n = 0; n < NUM_INPUTS; n++) begin : g_input_shift
    if (n < NUM_CHAINS) begin : g_first
      assign input_shift[n] = wpi_i[n];
    end else begin : g_next
      assign input_shift[n] = input_cell_q[n-NUM_CHAINS];
    end
  end

  assign input_capture = terminal_i & ~SECRET_MASK;

  // Input cells capture only in WP_EXTEST and hold at a capture in WP_INTEST and under the
  // override, so a core under test never records a terminal driven from outside its wrapper.
  always_ff @(posedge clk) begin
    for (int unsigned n = 0; n < NUM_INPUTS; n++) begin
      if (boundary_enable[n%NUM_CHAINS%GROUPS] && (scan_enable_i || run_extest)) begin
        input_cell_q[n] <= scan_enable_i ? input_shift[n] : input_capture[n];
      end
    end
  end

  // output cells
  for (genvar n = 0; n < NUM_OUTPUTS; n++) begin : g_output_shift
    if (n < NUM_CHAINS) begin : g_first
      assign output_shift[n] = junction[n];
    end else begin : g_next
      assign output_shift[n] = output_cell_q[n-NUM_CHAINS];
    end
  end

  // In WP_EXTEST the output cells hold through the launch and capture pulses, so the values
  // shifted into them still drive the interconnect when the input cells capture.
  always_ff @(posedge clk) begin
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      if (boundary_enable[n%NUM_CHAINS%GROUPS] && (scan_enable_i || !run_extest)) begin
        output_cell_q[n] <= scan_enable_i ? output_shift[n] : core_out_i[n];
      end
    end
  end

  // bypass flops
  always_ff @(posedge clk or negedge wsp_wrstn) begin
    if (!wsp_wrstn) begin
      bypass_q <= '0;
    end else if (core_wrap_flush) begin
      bypass_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_CHAINS; i++) begin
        if (run_safe && scan_enable_i && clock_enable_i[i%GROUPS]) bypass_q[i] <= wpi_i[i];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CHAINS >= 4 && NUM_CHAINS % 4 == 0)
    else $fatal(1, "NUM_CHAINS must be a multiple of 4");
    assert (GROUPS == 4)
    else $fatal(1, "the wrapper chains need four capture groups");
    assert (NUM_INPUTS >= 1 && NUM_OUTPUTS >= 1)
    else $fatal(1, "NUM_INPUTS and NUM_OUTPUTS must be at least 1");
  end

  // Set by a reset pulse of any width and cleared by the next edge, so the assertions sampled
  // at that edge see the reset without a disable on an asynchronous net.
  logic wir_reset_seen_q;

  always_ff @(posedge clk or negedge wsp_wrstn) begin
    if (!wsp_wrstn) wir_reset_seen_q <= 1'b1;
    else wir_reset_seen_q <= 1'b0;
  end

  function automatic logic [NUM_INPUTS-1:0] group_inputs(int unsigned group);
    logic [NUM_INPUTS-1:0] inputs;
    for (int unsigned n = 0; n < NUM_INPUTS; n++) inputs[n] = n % NUM_CHAINS % GROUPS == group;
    return inputs;
  endfunction

  logic boundary_instruction;
  logic [GROUPS-1:0] secret_capture;
  assign boundary_instruction = core_wrap_flush || wir_update_q inside {WP_INTEST, WP_EXTEST};

  wir_update_on_strobe_a :
  assert property (@(posedge clk) !(wsp_select_wir && wsp_update) |=> $stable(
      wir_update_q
  ) || wir_reset_seen_q);

  bypass_wpo_zero_a :
  assert property (@(posedge clk) !core_wrap_flush && wir_update_q == WS_BYPASS |-> wpo_o == '0);

  // The override isolates the core as WP_INTEST does. The cells have no reset, so these compare
  // with === to hold in four states before the first flush.
  flush_terminals_a :
  assert property (@(posedge clk)
      core_wrap_flush |-> terminal_o === SAFE_VALUE && core_in_o === input_cell_q
      && core_clock_enable_o === clock_enable_i);

  flush_bypass_cleared_a :
  assert property (@(posedge clk) core_wrap_flush |=> bypass_q == '0);

  for (genvar i = 0; i < NUM_CHAINS; i++) begin : g_chain_check
    localparam int unsigned INPUT_CELLS = cells_on_chain(NUM_INPUTS, i);
    localparam int unsigned OUTPUT_CELLS = cells_on_chain(NUM_OUTPUTS, i);
    localparam int unsigned GROUP = i % GROUPS;

    logic core_from;
    logic wpo_from;

    if (INPUT_CELLS > 0) begin : g_core_from_cell
      assign core_from = input_cell_q[last_cell(NUM_INPUTS, i)];
    end else begin : g_core_from_port
      assign core_from = wpi_i[i];
    end

    if (OUTPUT_CELLS > 0) begin : g_wpo_from_cell
      assign wpo_from = output_cell_q[last_cell(NUM_OUTPUTS, i)];
    end else begin : g_wpo_from_core
      assign wpo_from = core_chain_out_i[i];
    end

    flush_chain_ends_a :
    assert property (@(posedge clk)
        core_wrap_flush |-> core_chain_in_o[i] === core_from && wpo_o[i] === wpo_from);

    if (INPUT_CELLS > 0) begin : g_first_input
      flush_first_input_a :
      assert property (@(posedge clk)
          core_wrap_flush && scan_enable_i && clock_enable_i[GROUP]
          |=> input_cell_q[i] === $past(
          wpi_i[i]
      ));
    end

    if (OUTPUT_CELLS > 0) begin : g_first_output
      flush_first_output_a :
      assert property (@(posedge clk)
          core_wrap_flush && scan_enable_i && clock_enable_i[GROUP]
          |=> output_cell_q[i] === $past(
          core_chain_out_i[i]
      ));
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_secret_check
    localparam logic [NUM_INPUTS-1:0] GROUP_CELLS = group_inputs(g);
    localparam logic [NUM_INPUTS-1:0] SECRET_CELLS = SECRET_MASK & GROUP_CELLS;

    secret_never_captured_a :
    assert property (@(posedge clk)
        run_extest && clock_enable_i[g] && !scan_enable_i |=> (input_cell_q & SECRET_CELLS) == '0);

    // a capture pulse in WP_INTEST or under the override leaves the input cells as shifted
    intest_inputs_hold_a :
    assert property (@(posedge clk)
        boundary_instruction && !run_extest && clock_enable_i[g] && !scan_enable_i
        |=> (input_cell_q & GROUP_CELLS) === ($past(
        input_cell_q
    ) & GROUP_CELLS));

    assign secret_capture[g] = run_extest && clock_enable_i[g] && !scan_enable_i &&
        (terminal_i & SECRET_CELLS) != '0;
  end

  // instructions in effect, each counted per wrapper instance
  cp_decode_bypass :
  cover property (@(posedge clk) run_bypass);
  cp_decode_intest :
  cover property (@(posedge clk) run_intest && !core_wrap_flush);
  cp_decode_extest :
  cover property (@(posedge clk) run_extest);
  cp_decode_safe :
  cover property (@(posedge clk) run_safe);

  cp_secret_capture :
  cover property (@(posedge clk) secret_capture != '0);
`endif

endmodule
