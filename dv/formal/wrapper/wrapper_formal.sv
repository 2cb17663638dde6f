module bfs_wrapper_formal (
    input logic            clk,
    input logic            wsp_wrstn,
    input logic            wsp_select_wir,
    input logic            wsp_shift,
    input logic            wsp_capture,
    input logic            wsp_update,
    input logic            wsp_si,
    input logic            core_wrap_flush,
    input logic            scan_enable_i,
    input logic [3:0]      clock_enable_i,
    input logic [7:0]      chain_in_i,
    input logic [1:0][3:0] core_chain_out_i,
    input logic [1:0][4:0] terminal_i,
    input logic [1:0][5:0] core_out_i
);

  import bfs_pkg::*;

  localparam int unsigned CORES = 2;
  localparam int unsigned CHAINS = 4;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned WIR_CHAIN = CORES * WIR_WIDTH;

  localparam cfg_t CFG = '{
      NUM_CHAINS: CORES * CHAINS,
      NUM_CHANNELS: 2,
      MAX_CHAIN_LEN: 8,
      RS_T: CFG_DEFAULT.RS_T,
      CAPTURE_GROUPS: GROUPS,
      LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: 2,
      GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
      PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: CORES,
      MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS
  };

  // Core 0 has two input cells on chain 0 and an input cell without an output cell on chain 3.
  // Core 1 has chains without any boundary cell, or with LONG_OUTPUTS two output cells on chains
  // 0 and 1 and output cells alone on chains 2 and 3. Each core has one secret input and a safe
  // value that is not all zeros.
  localparam int unsigned INPUTS[CORES] = '{5, 2};
`ifdef LONG_OUTPUTS
  localparam int unsigned OUTPUTS[CORES] = '{3, 6};
`else
  localparam int unsigned OUTPUTS[CORES] = '{3, 1};
`endif
  localparam logic [4:0] SECRETS[CORES] = '{5'b10000, 5'b00010};
  localparam logic [5:0] SAFE_VALUES[CORES] = '{6'b000101, 6'b100001};

  // cell n of a boundary register sits on chain n mod CHAINS, in rising order from the chain input
  function automatic logic on_chain(int unsigned cells, int unsigned chain);
    return chain < cells;
  endfunction

  function automatic int unsigned last_on_chain(int unsigned cells, int unsigned chain);
    return chain + (cells - 1 - chain) / CHAINS * CHAINS;
  endfunction

  // wrapper serial port
  logic [CORES:0] serial;
  logic [CORES-1:0][WIR_WIDTH-1:0] shift_stage;
  logic [CORES-1:0][WIR_WIDTH-1:0] update_stage;

  assign serial[0] = wsp_si;

  // previous cycle
  logic past_valid_q = 1'b0;
  logic select_q;
  logic update_q;
  logic flush_q;
  logic scan_enable_q;
  logic [GROUPS-1:0] clock_enable_q;
  logic [CORES-1:0][WIR_WIDTH-1:0] shift_stage_q;
  logic [CORES-1:0][WIR_WIDTH-1:0] update_stage_q;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    select_q <= wsp_select_wir;
    update_q <= wsp_update;
    flush_q <= core_wrap_flush;
    scan_enable_q <= scan_enable_i;
    clock_enable_q <= clock_enable_i;
    shift_stage_q <= shift_stage;
    update_stage_q <= update_stage;
  end

  for (genvar k = 0; k < CORES; k++) begin : g_core
    localparam int unsigned IN = INPUTS[k];
    localparam int unsigned OUT = OUTPUTS[k];
    localparam logic [IN-1:0] SECRET = SECRETS[k][IN-1:0];
    localparam logic [OUT-1:0] SAFE = SAFE_VALUES[k][OUT-1:0];

    logic [CHAINS-1:0] wpo;
    logic [CHAINS-1:0] core_chain_in;
    logic [GROUPS-1:0] core_clock_enable;
    logic core_scan_enable;
    logic [IN-1:0] core_in;
    logic [OUT-1:0] terminal_out;

    bfs_wrapper #(
        .CFG        (CFG),
        .NUM_CHAINS (CHAINS),
        .NUM_INPUTS (IN),
        .NUM_OUTPUTS(OUT),
        .SAFE_VALUE (SAFE),
        .SECRET_MASK(SECRET)
    ) u_wrapper (
        .clk                (clk),
        .wsp_wrstn          (wsp_wrstn),
        .wsp_select_wir     (wsp_select_wir),
        .wsp_shift          (wsp_shift),
        .wsp_capture        (wsp_capture),
        .wsp_update         (wsp_update),
        .wsp_si             (serial[k]),
        .wsp_so             (serial[k+1]),
        .core_wrap_flush    (core_wrap_flush),
        .scan_enable_i      (scan_enable_i),
        .clock_enable_i     (clock_enable_i),
        .wpi_i              (chain_in_i[k*CHAINS+:CHAINS]),
        .wpo_o              (wpo),
        .core_scan_enable_o (core_scan_enable),
        .core_clock_enable_o(core_clock_enable),
        .core_chain_in_o    (core_chain_in),
        .core_chain_out_i   (core_chain_out_i[k]),
        .terminal_i         (terminal_i[k][IN-1:0]),
        .core_in_o          (core_in),
        .core_out_i         (core_out_i[k][OUT-1:0]),
        .terminal_o         (terminal_out)
    );

    logic [CHAINS-1:0] wpi;
    logic [IN-1:0] input_cells;
    logic [OUT-1:0] output_cells;
    logic [CHAINS-1:0] bypass;

    assign wpi = chain_in_i[k*CHAINS+:CHAINS];
    assign input_cells = u_wrapper.input_cell_q;
    assign output_cells = u_wrapper.output_cell_q;
    assign bypass = u_wrapper.bypass_q;
    assign shift_stage[k] = u_wrapper.wir_shift_q;
    assign update_stage[k] = u_wrapper.wir_update_q;

    // instruction as the specification decodes it
    wir_code_e code;
    logic bypass_code;
    logic intest_code;
    logic extest_code;
    logic safe_code;

    assign code = core_wrap_flush ? WP_INTEST : wir_code_e'(update_stage[k]);
    assign bypass_code = code == WS_BYPASS;
    assign intest_code = code == WP_INTEST;
    assign extest_code = code == WP_EXTEST;
    assign safe_code = !(bypass_code || intest_code || extest_code);

    // chain ends in WP_INTEST: the last input cell feeds the core chain, and the last output
    // cell, or the core chain where a chain has none, drives wpo
    logic [CHAINS-1:0] head;
    logic [CHAINS-1:0] intest_out;
    logic [CHAINS-1:0] extest_out;

    for (genvar i = 0; i < CHAINS; i++) begin : g_end
      if (on_chain(IN, i)) begin : g_input
        assign head[i] = input_cells[last_on_chain(IN, i)];
      end else begin : g_port
        assign head[i] = wpi[i];
      end

      if (on_chain(OUT, i)) begin : g_output
        assign intest_out[i] = output_cells[last_on_chain(OUT, i)];
        assign extest_out[i] = output_cells[last_on_chain(OUT, i)];
      end else if (on_chain(IN, i)) begin : g_input_only
        assign intest_out[i] = core_chain_out_i[k][i];
        assign extest_out[i] = head[i];
      end else begin : g_empty
        assign intest_out[i] = core_chain_out_i[k][i];
        assign extest_out[i] = 1'b0;
      end
    end

    // boundary cells one cycle on, from the cells, chain inputs and terminals of the last cycle
    logic [IN-1:0] input_next;
    logic [OUT-1:0] output_next;
    logic [CHAINS-1:0] bypass_next;
    logic [IN-1:0] input_cells_q;
    logic [OUT-1:0] output_cells_q;
    logic [CHAINS-1:0] bypass_q;
    logic boundary_code_q;
    logic intest_code_q;
    logic extest_code_q;
    logic safe_code_q;
    logic [CHAINS-1:0] wpi_q;
    logic [CHAINS-1:0] head_q;
    logic [CHAINS-1:0] core_chain_out_q;
    logic [IN-1:0] terminal_q;
    logic [OUT-1:0] core_out_q;

    always_ff @(posedge clk) begin
      input_cells_q <= input_cells;
      output_cells_q <= output_cells;
      bypass_q <= bypass;
      boundary_code_q <= intest_code || extest_code;
      intest_code_q <= intest_code;
      extest_code_q <= extest_code;
      safe_code_q <= safe_code;
      wpi_q <= wpi;
      head_q <= head;
      core_chain_out_q <= core_chain_out_i[k];
      terminal_q <= terminal_i[k][IN-1:0];
      core_out_q <= core_out_i[k][OUT-1:0];
    end

    always_comb begin
      for (int unsigned n = 0; n < IN; n++) begin
        input_next[n] = input_cells_q[n];
        if (boundary_code_q && clock_enable_q[n%CHAINS%GROUPS]) begin
          if (!scan_enable_q)
            input_next[n] = extest_code_q ? !SECRET[n] && terminal_q[n] : input_cells_q[n];
          else if (n < CHAINS) input_next[n] = wpi_q[n];
          else input_next[n] = input_cells_q[n-CHAINS];
        end
      end

      for (int unsigned n = 0; n < OUT; n++) begin
        output_next[n] = output_cells_q[n];
        if (boundary_code_q && clock_enable_q[n%CHAINS%GROUPS]) begin
          if (!scan_enable_q) output_next[n] = extest_code_q ? output_cells_q[n] : core_out_q[n];
          else if (n >= CHAINS) output_next[n] = output_cells_q[n-CHAINS];
          else if (intest_code_q) output_next[n] = core_chain_out_q[n];
          else output_next[n] = head_q[n];
        end
      end

      for (int unsigned i = 0; i < CHAINS; i++) begin
        bypass_next[i] = bypass_q[i];
        if (flush_q) bypass_next[i] = 1'b0;
        else if (safe_code_q && scan_enable_q && clock_enable_q[i%GROUPS])
          bypass_next[i] = wpi_q[i];
      end
    end

    // the override: WP_INTEST's chains, terminals and enables, and every boundary cell shifting
    // or capturing as WP_INTEST has it
    always_ff @(posedge clk) begin
      if (core_wrap_flush) begin
        flush_terminals_a :
        assert (terminal_out == SAFE && core_in == input_cells &&
                core_clock_enable == clock_enable_i && core_scan_enable == scan_enable_i);
        flush_chain_ends_a : assert (core_chain_in == head && wpo == intest_out);
      end
      if (past_valid_q && flush_q) begin
        flush_cells_a : assert (input_cells == input_next && output_cells == output_next);
        flush_bypass_cleared_a : assert (!wsp_wrstn || bypass == '0);
      end
    end

    // the update stage changes only at an update strobe with select, or at a WIR reset
    always_ff @(posedge clk) begin
      if (!wsp_wrstn)
        wir_reset_a : assert (shift_stage[k] == WS_BYPASS && update_stage[k] == WS_BYPASS);
      if (past_valid_q && wsp_wrstn) begin
        wir_update_on_strobe_a :
        assert (update_stage[k] == (select_q && update_q ? shift_stage_q[k] : update_stage_q[k]));
      end
    end

    // no chain in WS_BYPASS
    always_ff @(posedge clk) begin
      if (!core_wrap_flush && update_stage[k] == WS_BYPASS) bypass_wpo_zero_a : assert (wpo == '0);
    end

    // A capture in WP_EXTEST writes 0 into a secret cell whatever its terminal. Any other edge
    // leaves the cell as it was or shifts its chain neighbour in, so its terminal never reaches it.
    for (genvar n = 0; n < IN; n++) begin : g_secret
      if (SECRET[n]) begin : g_cell
        localparam int unsigned GROUP = n % CHAINS % GROUPS;

        always_ff @(posedge clk) begin
          if (past_valid_q && extest_code_q && clock_enable_q[GROUP] && !scan_enable_q) begin
            secret_never_captured_a : assert (!input_cells[n]);
          end
          if (past_valid_q) begin
            secret_shift_or_hold_a :
            assert (input_cells[n] == input_cells_q[n] ||
                    boundary_code_q && clock_enable_q[GROUP] &&
                    (!scan_enable_q || input_cells[n] == (n < CHAINS ? wpi_q[n] : input_cells_q[n-CHAINS])));
          end
        end
      end
    end

    // the instruction table beyond the override
    always_ff @(posedge clk) begin
      instruction_terminals_a :
      assert (core_in == (bypass_code ? terminal_i[k][IN-1:0] : input_cells) &&
              terminal_out == (bypass_code ? core_out_i[k][OUT-1:0] : extest_code ? output_cells : SAFE) &&
              core_clock_enable == (bypass_code || intest_code ? clock_enable_i : '0) &&
              core_scan_enable == scan_enable_i);
      instruction_chains_a :
      assert (core_chain_in == (intest_code ? head : '0) &&
              wpo == (intest_code ? intest_out : extest_code ? extest_out : safe_code ? bypass : '0));
      if (past_valid_q) begin
        instruction_cells_a : assert (input_cells == input_next && output_cells == output_next);
        instruction_bypass_a : assert (!wsp_wrstn || bypass == bypass_next);
      end
    end
  end

  // The wrapper chain as the port controller sees it: one shift register from wsp_si through
  // wrapper 0, with one strobe at a time. Two strobes in one cycle leave the model until the next
  // WIR reset, since the specification rules them out.
  logic [WIR_CHAIN-1:0] model_shift_q;
  logic [WIR_CHAIN-1:0] model_update_q;
  logic model_valid_q = 1'b0;
  logic [2:0] strobes;

  assign strobes = wsp_select_wir ? {wsp_shift, wsp_capture, wsp_update} : '0;

  always_ff @(posedge clk or negedge wsp_wrstn) begin
    if (!wsp_wrstn) begin
      model_shift_q  <= '0;
      model_update_q <= '0;
      model_valid_q  <= 1'b1;
    end else begin
      if (strobes == 3'b100) model_shift_q <= {wsp_si, model_shift_q[WIR_CHAIN-1:1]};
      if (strobes == 3'b010) model_shift_q <= model_update_q;
      if (strobes == 3'b001) model_update_q <= model_shift_q;
      if (strobes != '0 && (strobes & (strobes - 1'b1)) != '0) model_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (model_valid_q) begin
      wir_chain_model_a :
      assert ({shift_stage[0], shift_stage[1]} == model_shift_q &&
              {update_stage[0], update_stage[1]} == model_update_q && serial[CORES] == model_shift_q[0]);
    end
  end

`ifdef REACH
  // the checks above are not vacuous
  logic [1:0] secret_q;
  logic [1:0] secret_terminal_q;
  logic [1:0] secret_capture_q;
  logic hold_capture_q;
  logic model_valid_before_q;

  always_ff @(posedge clk) begin
    model_valid_before_q <= model_valid_q;
    secret_q <= {g_core[1].input_cells[1], g_core[0].input_cells[4]};
    secret_terminal_q <= {terminal_i[1][1], terminal_i[0][4]};
    secret_capture_q <= {
      g_core[1].extest_code && clock_enable_i[1] && !scan_enable_i,
      g_core[0].extest_code && clock_enable_i[0] && !scan_enable_i
    };
    hold_capture_q <= g_core[0].intest_code && clock_enable_i[0] && !scan_enable_i &&
        terminal_i[0][0] != g_core[0].input_cells[0];
  end

  always_ff @(posedge clk) begin
    if (model_valid_q && !core_wrap_flush) begin
      for (int unsigned k = 0; k < CORES; k++) begin
        cover (update_stage[k] == WS_BYPASS && update_stage[1-k] == WP_INTEST);
        cover (update_stage[k] == WP_INTEST && update_stage[1-k] == WP_EXTEST);
        cover (update_stage[k] == WP_EXTEST && update_stage[1-k] == WS_SAFE);
        cover (update_stage[k] == WS_SAFE && update_stage[1-k] == WS_BYPASS);
        cover (update_stage[k] == 3'd6 && update_stage[1-k] == WP_INTEST);
      end
      cover (update_stage[1] == WS_SAFE && g_core[1].wpo[2]);
      cover (update_stage[0] == WP_EXTEST && g_core[0].wpo[3]);
    end
    if (past_valid_q && model_valid_q && core_wrap_flush) begin
      cover (update_stage[0] == WS_SAFE && g_core[0].wpo[0] && g_core[0].core_chain_in[0]);
    end
    if (past_valid_q) begin
      cover (secret_q[0] && secret_terminal_q[0] && secret_capture_q[0]);
      cover (secret_q[1] && secret_terminal_q[1] && secret_capture_q[1]);
      cover (hold_capture_q && flush_q);
      cover (hold_capture_q && !flush_q);
    end
    if (past_valid_q && model_valid_before_q) begin
      cover (select_q && update_q && wsp_wrstn && update_stage[1] != update_stage_q[1]);
      cover (!wsp_wrstn && update_stage_q == {WP_EXTEST, WS_SAFE});
      cover (g_core[0].extest_code_q && clock_enable_q[0] && !scan_enable_q &&
             g_core[0].core_out_q[0] != g_core[0].output_cells_q[0]);
`ifdef LONG_OUTPUTS
      cover (flush_q && scan_enable_q && clock_enable_q[0] &&
             g_core[1].output_cells[4] != g_core[1].output_cells_q[4]);
      cover (!core_wrap_flush && update_stage[1] == WP_EXTEST && g_core[1].wpo[2]);
`endif
    end
  end
`endif

endmodule
