module bfs_wsp_ctrl
  import bfs_pkg::*;
#(
    parameter cfg_t CFG   = CFG_DEFAULT,
    parameter type  req_t = bfs_pkg::wsp_req_t
) (
    input  logic            clk,
    input  logic            rst_n,
    // operations from the transition sequencer
    input  logic            req_valid_i,
    output logic            req_ready_o,
    input  req_t            req_i,
    input  logic            abort_i,
    output logic            rsp_valid_o,
    output wsp_rsp_t        rsp_o,
    // override
    input  logic            isolate_i,
    input  logic            release_i,
    // the scan path is only watched by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            scan_busy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // wrapper serial port
    output logic            wsp_wrstn_o,
    output logic            wsp_select_wir_o,
    output logic            wsp_shift_o,
    output logic            wsp_capture_o,
    output logic            wsp_update_o,
    output logic            wsp_si_o,
    input  logic            wsp_so_i,
    output logic            core_wrap_flush_o,
    output wrapper_status_t status_o
);

  localparam int unsigned CHAIN = wir_chain_length(CFG);
  localparam int unsigned LOAD_CYCLES = 2 * CHAIN + 4;
  localparam int unsigned STEP_WIDTH = $clog2(LOAD_CYCLES);
  localparam int unsigned CORE_WIDTH = $clog2(MAX_CORES);

  // pin cycles of a load
  localparam logic [STEP_WIDTH-1:0] LOAD_UPDATE = STEP_WIDTH'(CHAIN);
  localparam logic [STEP_WIDTH-1:0] LOAD_CAPTURE = STEP_WIDTH'(CHAIN + 1);
  localparam logic [STEP_WIDTH-1:0] LOAD_READ_FIRST = STEP_WIDTH'(CHAIN + 2);
  localparam logic [STEP_WIDTH-1:0] LOAD_READ_LAST = STEP_WIDTH'(2 * CHAIN + 1);
  localparam logic [STEP_WIDTH-1:0] LOAD_RESPONSE = STEP_WIDTH'(2 * CHAIN + 3);

  // pin cycles of a check
  localparam logic [STEP_WIDTH-1:0] CHECK_CAPTURE = STEP_WIDTH'(1);
  localparam logic [STEP_WIDTH-1:0] CHECK_READ_FIRST = STEP_WIDTH'(2);
  localparam logic [STEP_WIDTH-1:0] CHECK_READ_LAST = STEP_WIDTH'(CHAIN + 1);
  localparam logic [STEP_WIDTH-1:0] CHECK_RESPONSE = STEP_WIDTH'(CHAIN + 3);

  localparam logic [CORE_WIDTH-1:0] FIRST_CORE = CORE_WIDTH'(CFG.NUM_CORES - 1);

  logic busy_q, busy_d;
  wsp_op_e op_q, op_d;
  logic [STEP_WIDTH-1:0] step_q, step_d;
  logic [CHAIN-1:0] pattern_q, pattern_d;
  logic expected_q, expected_d;
  logic sample_q;
  logic sample_valid_q;
  logic sample_expected_q;
  logic [CORE_WIDTH-1:0] core_q, core_d;
  logic [1:0] bit_q, bit_d;
  logic [MAX_CORES-1:0] cores_q, cores_d;
  logic armed_q, armed_d;
  logic override_d;
  logic load_failed_q;
  logic check_failed_q;
  logic [MAX_CORES-1:0] load_cores_q;
  logic [MAX_CORES-1:0] check_cores_q;

  logic take;
  logic mismatch;
  logic read_now;
  logic shift_d;
  logic capture_d;
  logic update_d;
  logic select_d;
  logic wrstn_d;
  logic si_d;
  logic rsp_valid_d;
  logic [CHAIN-1:0] sequence_bits;

  // s(j) is bit j mod 3 of the code of core N - 1 - j / 3, so the last core enters first
  always_comb begin
    for (int unsigned j = 0; j < CHAIN; j++) begin
      sequence_bits[j] = req_i.codes[CFG.NUM_CORES-1-j/WIR_WIDTH][j%WIR_WIDTH];
    end
  end

  // abort wins over a request in the same cycle
  assign req_ready_o = !busy_q && !abort_i;
  assign take = req_valid_i && req_ready_o;

  // the pin cycle shown now is a read-back cycle
  assign read_now = busy_q && (op_q == WSP_OP_LOAD ?
      (step_q >= LOAD_READ_FIRST && step_q <= LOAD_READ_LAST) :
      (step_q >= CHECK_READ_FIRST && step_q <= CHECK_READ_LAST));

  // compare stage, one cycle behind the sample
  assign mismatch = sample_valid_q && (sample_q != sample_expected_q);

  always_comb begin
    busy_d = busy_q;
    op_d = op_q;
    step_d = step_q;
    pattern_d = pattern_q;
    expected_d = 1'b0;
    core_d = core_q;
    bit_d = bit_q;
    cores_d = cores_q;
    armed_d = armed_q;
    shift_d = 1'b0;
    capture_d = 1'b0;
    update_d = 1'b0;
    wrstn_d = 1'b1;
    si_d = 1'b0;
    rsp_valid_d = 1'b0;

    // mismatching cores, counted down from the last core every three bits
    if (sample_valid_q) begin
      if (mismatch) cores_d[core_q] = 1'b1;
      if (bit_q == 2'd2) begin
        bit_d  = '0;
        core_d = core_q - 1'b1;
      end else begin
        bit_d = bit_q + 1'b1;
      end
    end

    if (take) begin
      busy_d = 1'b1;
      op_d = req_i.op;
      step_d = '0;
      pattern_d = (req_i.op == WSP_OP_LOAD) ? sequence_bits : '0;
      core_d = FIRST_CORE;
      bit_d = '0;
      cores_d = '0;
    end else if (busy_q) begin
      step_d = step_q + 1'b1;
    end

    // pins of the next pin cycle
    if (busy_d && op_d == WSP_OP_LOAD) begin
      if (step_d < LOAD_UPDATE || (step_d >= LOAD_READ_FIRST && step_d <= LOAD_READ_LAST)) begin
        shift_d = 1'b1;
        si_d = (step_d < LOAD_UPDATE) ? pattern_d[0] : !pattern_d[0];
        expected_d = pattern_d[0];
        pattern_d = {pattern_d[0], pattern_d[CHAIN-1:1]};
      end
      update_d  = (step_d == LOAD_UPDATE);
      capture_d = (step_d == LOAD_CAPTURE);
      if (step_d == LOAD_RESPONSE) begin
        busy_d = 1'b0;
        rsp_valid_d = 1'b1;
      end
    end else if (busy_d) begin
      wrstn_d   = (step_d != '0);
      capture_d = (step_d == CHECK_CAPTURE);
      shift_d   = (step_d >= CHECK_READ_FIRST && step_d <= CHECK_READ_LAST);
      if (step_d == CHECK_RESPONSE) begin
        busy_d = 1'b0;
        rsp_valid_d = 1'b1;
      end
    end

    // a running operation stops at once and gives no response
    if (abort_i) begin
      busy_d = 1'b0;
      shift_d = 1'b0;
      capture_d = 1'b0;
      update_d = 1'b0;
      wrstn_d = 1'b1;
      si_d = 1'b0;
      rsp_valid_d = 1'b0;
    end

    // a release needs a passed response with nothing since
    if (take || abort_i || isolate_i) armed_d = 1'b0;
    if (rsp_valid_d) armed_d = !(|cores_d);
  end

  assign select_d = shift_d || capture_d || update_d;

  // the override rises for an isolate and for every operation, and falls only on a release
  always_comb begin
    override_d = core_wrap_flush_o;
    if (isolate_i || take) override_d = 1'b1;
    else if (release_i && armed_q && !abort_i) override_d = 1'b0;
  end

  // control and pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      op_q <= WSP_OP_CHECK;
      step_q <= '0;
      pattern_q <= '0;
      expected_q <= 1'b0;
      sample_q <= 1'b0;
      sample_valid_q <= 1'b0;
      sample_expected_q <= 1'b0;
      core_q <= '0;
      bit_q <= '0;
      cores_q <= '0;
      armed_q <= 1'b0;
      wsp_wrstn_o <= 1'b0;
      wsp_select_wir_o <= 1'b0;
      wsp_shift_o <= 1'b0;
      wsp_capture_o <= 1'b0;
      wsp_update_o <= 1'b0;
      wsp_si_o <= 1'b0;
      core_wrap_flush_o <= 1'b1;
    end else begin
      busy_q <= busy_d;
      op_q <= op_d;
      step_q <= step_d;
      pattern_q <= pattern_d;
      expected_q <= expected_d;
      sample_q <= wsp_so_i;
      sample_valid_q <= read_now && !abort_i;
      sample_expected_q <= expected_q;
      core_q <= core_d;
      bit_q <= bit_d;
      cores_q <= cores_d;
      armed_q <= armed_d;
      wsp_wrstn_o <= wrstn_d;
      wsp_select_wir_o <= select_d;
      wsp_shift_o <= shift_d;
      wsp_capture_o <= capture_d;
      wsp_update_o <= update_d;
      wsp_si_o <= si_d;
      core_wrap_flush_o <= override_d;
    end
  end

  // response and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
      load_failed_q <= 1'b0;
      check_failed_q <= 1'b0;
      load_cores_q <= '0;
      check_cores_q <= '0;
    end else begin
      rsp_valid_o <= rsp_valid_d;
      if (rsp_valid_d) begin
        rsp_o <= '{pass: !(|cores_d), cores: cores_d};
        if (op_q == WSP_OP_LOAD) begin
          load_failed_q <= |cores_d;
          load_cores_q  <= cores_d;
        end else begin
          check_failed_q <= |cores_d;
          check_cores_q  <= cores_d;
        end
      end
    end
  end

  assign status_o = '{
          reserved: '0,
          flush_override: core_wrap_flush_o,
          check_failed: check_failed_q,
          load_failed: load_failed_q,
          check_cores: check_cores_q,
          load_cores: load_cores_q
      };

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  logic check_start_q;
  logic passed_q;

  // reset counts as the start of a check for the WIR reset pin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_start_q <= 1'b1;
      passed_q <= 1'b0;
    end else begin
      check_start_q <= take && req_i.op == WSP_OP_CHECK;
      if (rsp_valid_o) passed_q <= rsp_o.pass;
      if (take || abort_i || isolate_i) passed_q <= 1'b0;
    end
  end

  strobe_select_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wsp_shift_o || wsp_capture_o || wsp_update_o) |-> wsp_select_wir_o);

  strobe_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wsp_shift_o, wsp_capture_o, wsp_update_o}
  ));

  strobe_scan_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wsp_shift_o || wsp_capture_o || wsp_update_o) |-> !scan_busy_i);

  override_release_a :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      core_wrap_flush_o
  ) |-> $past(
      release_i && !isolate_i && !take && !abort_i && (rsp_valid_o ? rsp_o.pass : passed_q)
  ));

  wrstn_check_a :
  assert property (@(posedge clk) disable iff (!rst_n) !wsp_wrstn_o |-> check_start_q);

  // every operation runs under the override
  select_isolated_a :
  assert property (@(posedge clk) disable iff (!rst_n) wsp_select_wir_o |-> core_wrap_flush_o);

  // a response ends a running operation
  response_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o |-> $past(busy_q) && !busy_q);

  cover_load_fail_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_o && !rsp_o.pass && op_q == WSP_OP_LOAD);

  cover_check_fail_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_o && !rsp_o.pass && op_q == WSP_OP_CHECK);

  cover_abort_c :
  cover property (@(posedge clk) disable iff (!rst_n) abort_i && busy_q);
`endif

endmodule
