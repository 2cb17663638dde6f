module bfs_wsp_formal (
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid_i,
    input bfs_pkg::wsp_req_t req_i,
    input logic              abort_i,
    input logic              isolate_i,
    input logic              release_i,
    input logic              scan_busy_i,
    input logic              so_fault_i
);

  import bfs_pkg::*;

  localparam int unsigned CORES = 2;
  localparam int unsigned CHAIN = CORES * WIR_WIDTH;
  localparam int unsigned PIN_WIDTH = 5;

  localparam cfg_t CFG = '{
      NUM_CHAINS: 8,
      NUM_CHANNELS: 2,
      MAX_CHAIN_LEN: 8,
      RS_T: CFG_DEFAULT.RS_T,
      CAPTURE_GROUPS: CFG_DEFAULT.CAPTURE_GROUPS,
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

  // read-back cycles of a load and of a check, counted from pin cycle 0
  localparam logic [PIN_WIDTH-1:0] LOAD_READ_FIRST = PIN_WIDTH'(CHAIN + 2);
  localparam logic [PIN_WIDTH-1:0] CHECK_READ_FIRST = PIN_WIDTH'(2);

  logic req_ready;
  logic rsp_valid;
  wsp_rsp_t rsp;
  logic wrstn;
  logic select_wir;
  logic shift;
  logic capture;
  logic update;
  logic si;
  logic so;
  logic flush;
  wrapper_status_t status;

  bfs_wsp_ctrl #(
      .CFG(CFG)
  ) u_wsp_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready),
      .req_i            (req_i),
      .abort_i          (abort_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .isolate_i        (isolate_i),
      .release_i        (release_i),
      .scan_busy_i      (scan_busy_i),
      .wsp_wrstn_o      (wrstn),
      .wsp_select_wir_o (select_wir),
      .wsp_shift_o      (shift),
      .wsp_capture_o    (capture),
      .wsp_update_o     (update),
      .wsp_si_o         (si),
      .wsp_so_i         (so),
      .core_wrap_flush_o(flush),
      .status_o         (status)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  logic take;

  assign take = req_valid_i && req_ready;

  // Behavioural WIR chain of both wrappers, wrapper 0 in the upper bits, as the wrapper proof
  // checks it against two bfs_wrapper instances. A free fault on the return path lets every
  // read-back value occur.
  logic [CHAIN-1:0] shift_stage_q;
  logic [CHAIN-1:0] update_stage_q;

  always_ff @(posedge clk or negedge wrstn) begin
    if (!wrstn) begin
      shift_stage_q  <= '0;
      update_stage_q <= '0;
    end else if (select_wir) begin
      if (shift) shift_stage_q <= {si, shift_stage_q[CHAIN-1:1]};
      else if (capture) shift_stage_q <= update_stage_q;
      if (update) update_stage_q <= shift_stage_q;
    end
  end

  assign so = shift_stage_q[0] ^ so_fault_i;

  // the transition sequencer keeps the scan path still from a request until its response or abort
  logic port_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_busy_q <= 1'b0;
    else if (take) port_busy_q <= 1'b1;
    else if (rsp_valid || abort_i) port_busy_q <= 1'b0;
  end

  always_comb begin
    if (port_busy_q) assume (!scan_busy_i);
  end

  // read-back at the pins: s(j) is bit j mod 3 of the code of core N - 1 - j / 3, and a check
  // reads WS_BYPASS from every core
  function automatic logic [CHAIN-1:0] load_sequence(wir_codes_t codes);
    logic [CHAIN-1:0] bits;
    for (int unsigned j = 0; j < CHAIN; j++) bits[j] = codes[CORES-1-j/WIR_WIDTH][j%WIR_WIDTH];
    return bits;
  endfunction

  function automatic logic [CHAIN-1:0] update_image(wir_codes_t codes);
    logic [CHAIN-1:0] image;
    for (int unsigned k = 0; k < CORES; k++) image[(CORES-1-k)*WIR_WIDTH+:WIR_WIDTH] = codes[k];
    return image;
  endfunction

  logic active_q;
  wsp_op_e op_q;
  logic [PIN_WIDTH-1:0] pin_q;
  logic [CHAIN-1:0] expected_q;
  logic [MAX_CORES-1:0] bad_cores_q;
  logic finished_q;
  logic [1:0] finished_age_q;
  logic read_passed_q;
  logic [CHAIN-1:0] image_q;

  logic [PIN_WIDTH-1:0] read_first;
  logic reading;
  logic [PIN_WIDTH-1:0] read_bit;
  logic read_last;
  logic [MAX_CORES-1:0] bad_now;

  assign read_first = op_q == WSP_OP_LOAD ? LOAD_READ_FIRST : CHECK_READ_FIRST;
  assign reading = active_q && pin_q >= read_first && pin_q < read_first + PIN_WIDTH'(CHAIN);
  assign read_bit = pin_q - read_first;
  assign read_last = reading && read_bit == PIN_WIDTH'(CHAIN - 1);

  always_comb begin
    bad_now = bad_cores_q;
    if (reading && so != expected_q[read_bit]) bad_now[CORES-1-read_bit/WIR_WIDTH] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      op_q <= WSP_OP_CHECK;
      pin_q <= '0;
      expected_q <= '0;
      bad_cores_q <= '0;
      finished_q <= 1'b0;
      finished_age_q <= '0;
      read_passed_q <= 1'b0;
      image_q <= '0;
    end else begin
      if (active_q) pin_q <= pin_q + 1'b1;
      if (finished_q) finished_age_q <= finished_age_q + 1'b1;
      if (reading) bad_cores_q <= bad_now;
      if (read_last) begin
        active_q <= 1'b0;
        finished_q <= 1'b1;
        finished_age_q <= 2'd1;
        read_passed_q <= bad_now == '0;
      end
      if (rsp_valid || abort_i) finished_q <= 1'b0;
      if (abort_i && active_q) begin
        active_q <= 1'b0;
        read_passed_q <= 1'b0;
      end
      if (take) begin
        active_q <= 1'b1;
        op_q <= req_i.op;
        pin_q <= '0;
        expected_q <= req_i.op == WSP_OP_LOAD ? load_sequence(req_i.codes) : '0;
        bad_cores_q <= '0;
        finished_q <= 1'b0;
        read_passed_q <= 1'b0;
        image_q <= req_i.op == WSP_OP_LOAD ? update_image(req_i.codes) : '0;
      end
    end
  end

  // last response, cleared by a request, an abort or an isolate
  logic response_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) response_passed_q <= 1'b0;
    else if (take || abort_i || isolate_i) response_passed_q <= 1'b0;
    else if (rsp_valid) response_passed_q <= rsp.pass;
  end

  // status of the last load and the last check, from the read-back at the pins, shown from the
  // cycle of the response
  logic [MAX_CORES-1:0] load_cores_q;
  logic [MAX_CORES-1:0] check_cores_q;
  logic [MAX_CORES-1:0] load_cores;
  logic [MAX_CORES-1:0] check_cores;

  assign load_cores  = rsp_valid && op_q == WSP_OP_LOAD ? bad_cores_q : load_cores_q;
  assign check_cores = rsp_valid && op_q == WSP_OP_CHECK ? bad_cores_q : check_cores_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_cores_q  <= '0;
      check_cores_q <= '0;
    end else if (rsp_valid && op_q == WSP_OP_LOAD) begin
      load_cores_q <= bad_cores_q;
    end else if (rsp_valid) begin
      check_cores_q <= bad_cores_q;
    end
  end

  // the previous cycle
  logic past_valid_q = 1'b0;
  logic flush_q;
  logic released_q;
  logic read_passed_before_q;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    flush_q <= flush;
    released_q <= release_i && !isolate_i && !take && !abort_i && (rsp_valid ? rsp.pass : response_passed_q);
    read_passed_before_q <= read_passed_q && !take;
  end

  logic strobe;

  assign strobe = shift || capture || update;

  // pins of each cycle by the load and check tables, and quiet pins outside an operation
  logic after_reset_q;
  logic [5:0] pins;
  logic [5:0] table_pins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b0;
    else after_reset_q <= 1'b1;
  end

  assign pins = {wrstn, select_wir, shift, capture, update, si};

  always_comb begin
    table_pins = {after_reset_q, 5'b00000};
    if (active_q && op_q == WSP_OP_LOAD) begin
      if (pin_q < PIN_WIDTH'(CHAIN)) table_pins = {3'b111, 2'b00, expected_q[pin_q]};
      else if (pin_q == PIN_WIDTH'(CHAIN)) table_pins = 6'b110010;
      else if (pin_q == PIN_WIDTH'(CHAIN + 1)) table_pins = 6'b110100;
      else table_pins = {3'b111, 2'b00, !expected_q[read_bit]};
    end else if (active_q) begin
      if (pin_q == '0) table_pins = 6'b000000;
      else if (pin_q == PIN_WIDTH'(1)) table_pins = 6'b110100;
      else table_pins = 6'b111000;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      strobe_select_a : assert (!strobe || select_wir);
      strobe_single_a : assert ({shift, capture, update} inside {3'b000, 3'b001, 3'b010, 3'b100});
      strobe_scan_idle_a : assert (!strobe || !scan_busy_i);
      pins_table_a : assert (pins == table_pins);

      // a response answers the read-back seen at the pins, core by core
      response_readback_a :
      assert (!rsp_valid || finished_q && rsp.pass == (bad_cores_q == '0) && rsp.cores == bad_cores_q);
      response_cycle_a : assert (rsp_valid == (finished_q && finished_age_q == 2'd2));
    end
    if (!rst_n) reset_pins_a : assert (flush && pins == '0 && !rsp_valid);
    status_a :
    assert (status.flush_override == flush && status.load_cores == load_cores &&
            status.load_failed == (load_cores != '0) && status.check_cores == check_cores &&
            status.check_failed == (check_cores != '0) && status.reserved == '0);
    if (rst_n && past_valid_q && flush_q && !flush) begin
      override_release_a : assert (released_q);
      override_read_back_a : assert (read_passed_before_q);
      override_codes_loaded_a : assert (update_stage_q == image_q);
    end
  end

`ifdef REACH
  // the checks above are not vacuous
  logic load_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_passed_q <= 1'b0;
    else if (rsp_valid) load_passed_q <= rsp.pass && op_q == WSP_OP_LOAD;
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      cover (flush_q && !flush && op_q == WSP_OP_LOAD && image_q[WIR_WIDTH+:WIR_WIDTH] == WP_EXTEST &&
             image_q[WIR_WIDTH-1:0] == WS_SAFE);
      cover (flush_q && !flush && op_q == WSP_OP_CHECK);
      cover (rsp_valid && !rsp.pass && rsp.cores[0] && !rsp.cores[1] && op_q == WSP_OP_LOAD);
      cover (rsp_valid && !rsp.pass && op_q == WSP_OP_CHECK);
      cover (abort_i && active_q && op_q == WSP_OP_LOAD && pin_q == LOAD_READ_FIRST);
      cover (load_passed_q && release_i && abort_i && !isolate_i);
      cover (load_passed_q && release_i && isolate_i);
      cover (scan_busy_i && !port_busy_q && !flush);
    end
  end
`endif

endmodule
