module bfs_tap
  import bfs_pkg::*;
#(
    parameter type snapshot_t = bfs_pkg::tap_snapshot_t
) (
    input  logic      tck,
    // the assertions read this reset in disable iff only
    /* verilator lint_off SYNCASYNCNET */
    input  logic      trst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      tms,
    input  logic      tdi,
    output logic      tdo,
    output logic      tdo_oe,
    output logic      tap_reset_o,
    input  logic      sys_ready_i,
    output logic      cmd_valid_o,
    input  logic      cmd_ready_i,
    output tap_cmd_t  cmd_o,
    input  logic      snapshot_valid_i,
    input  snapshot_t snapshot_i
);

  localparam int unsigned IDCODE_DR_WIDTH = 32;
  localparam int unsigned BYPASS_DR_WIDTH = 1;
  localparam int unsigned DR_WIDTH = CHALLENGE_DR_WIDTH;
  localparam int unsigned CHALLENGE_PAD_WIDTH = 4;
  localparam int unsigned CHALLENGE_LEVEL_LSB = 1;
  localparam int unsigned CONFIG_OP_WIDTH = 2;
  localparam int unsigned CONFIG_ADDR_LSB = CONFIG_OP_WIDTH;
  localparam int unsigned CONFIG_DATA_LSB = CONFIG_ADDR_LSB + CFG_ADDR_WIDTH;
  localparam logic [IR_WIDTH-1:0] IR_CAPTURE_VALUE = 8'b0000_0001;

  // state codes of the IEEE 1149.1 reference implementation
  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'hF,
    RUN_TEST_IDLE    = 4'hC,
    SELECT_DR_SCAN   = 4'h7,
    CAPTURE_DR       = 4'h6,
    SHIFT_DR         = 4'h2,
    EXIT1_DR         = 4'h1,
    PAUSE_DR         = 4'h3,
    EXIT2_DR         = 4'h0,
    UPDATE_DR        = 4'h5,
    SELECT_IR_SCAN   = 4'h4,
    CAPTURE_IR       = 4'hE,
    SHIFT_IR         = 4'hA,
    EXIT1_IR         = 4'h9,
    PAUSE_IR         = 4'hB,
    EXIT2_IR         = 4'h8,
    UPDATE_IR        = 4'hD
  } tap_state_e;

  typedef enum logic [2:0] {
    DR_BYPASS,
    DR_IDCODE,
    DR_CHALLENGE,
    DR_RESPONSE,
    DR_STATUS,
    DR_CONFIG
  } dr_select_e;

  typedef enum logic [CONFIG_OP_WIDTH-1:0] {
    CONFIG_READ  = 2'd0,
    CONFIG_WRITE = 2'd1,
    CONFIG_ABORT = 2'd2,
    CONFIG_APPLY = 2'd3
  } config_op_e;

  tap_state_e                state_q;
  tap_state_e                state_next;
  logic                      reset_q;
  logic       [IR_WIDTH-1:0] ir_shift_q;
  logic       [IR_WIDTH-1:0] ir_q;
  dr_select_e                dr_select;
  logic       [DR_WIDTH-1:0] dr_q;
  logic       [DR_WIDTH-1:0] capture_value;
  logic                      tdo_q;
  logic                      tdo_oe_q;
  snapshot_t                 snapshot_q;
  logic                      nonce_stale_q;
  logic                      overrun_q;
  logic                      refused_q;
  status_t                   status_word;
  logic                      command;
  logic                      challenge_request;

  // state machine
  always_comb begin
    unique case (state_q)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_next = tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
    endcase
  end

  // trst_n acts without a release synchronizer, so the first rising edge of
  // tck after its release already moves the controller
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_q <= TEST_LOGIC_RESET;
      reset_q <= 1'b1;
    end else begin
      state_q <= state_next;
      reset_q <= (state_next == TEST_LOGIC_RESET);
    end
  end

  assign tap_reset_o = reset_q;

  // instruction register
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift_q <= IR_CAPTURE_VALUE;
      ir_q <= IR_IDCODE;
    end else begin
      if (state_q == TEST_LOGIC_RESET) begin
        ir_q <= IR_IDCODE;
      end else if (state_q == UPDATE_IR) begin
        ir_q <= ir_shift_q;
      end

      if (state_q == CAPTURE_IR) begin
        ir_shift_q <= IR_CAPTURE_VALUE;
      end else if (state_q == SHIFT_IR) begin
        ir_shift_q <= {tdi, ir_shift_q[IR_WIDTH-1:1]};
      end
    end
  end

  always_comb begin
    case (ir_q)
      IR_IDCODE: dr_select = DR_IDCODE;
      IR_CHALLENGE: dr_select = DR_CHALLENGE;
      IR_RESPONSE: dr_select = DR_RESPONSE;
      IR_STATUS: dr_select = DR_STATUS;
      IR_CONFIG: dr_select = DR_CONFIG;
      default: dr_select = DR_BYPASS;
    endcase
  end

  // system snapshot and tck-side flags
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      snapshot_q <= '0;
    end else if (snapshot_valid_i) begin
      snapshot_q <= snapshot_i;
    end
  end

  assign challenge_request = (state_q == UPDATE_DR) && (dr_select == DR_CHALLENGE) && dr_q[0];
  assign command = (state_q == UPDATE_DR) &&
      (challenge_request || (dr_select == DR_RESPONSE) || (dr_select == DR_CONFIG));

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      nonce_stale_q <= 1'b1;
      overrun_q <= 1'b0;
      refused_q <= 1'b0;
    end else if (state_q == TEST_LOGIC_RESET) begin
      nonce_stale_q <= 1'b1;
      overrun_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      if (challenge_request) begin
        nonce_stale_q <= 1'b1;
      end else if (snapshot_valid_i) begin
        nonce_stale_q <= 1'b0;
      end

      if (command) begin
        refused_q <= !sys_ready_i;
        if (sys_ready_i && !cmd_ready_i) begin
          overrun_q <= 1'b1;
        end
      end
    end
  end

  // capture values
  always_comb begin
    status_word = snapshot_q.status;
    status_word.sys_ready = sys_ready_i;
    status_word.overrun = overrun_q;
    if (refused_q || !sys_ready_i) begin
      status_word.refusal = REFUSE_LOCKED;
    end

    capture_value = '0;
    unique case (dr_select)
      DR_IDCODE: capture_value = DR_WIDTH'(IDCODE_VALUE);
      DR_CHALLENGE: begin
        capture_value = {
          snapshot_q.nonce,
          snapshot_q.device_id,
          {CHALLENGE_PAD_WIDTH{1'b0}},
          snapshot_q.nonce_level,
          snapshot_q.nonce_serial,
          snapshot_q.nonce_valid && !nonce_stale_q
        };
      end
      DR_STATUS: capture_value = DR_WIDTH'(status_word);
      DR_CONFIG: begin
        capture_value = DR_WIDTH'({
          snapshot_q.cfg_read_data, snapshot_q.cfg_read_addr, 1'b0, snapshot_q.cfg_read_valid
        });
      end
      DR_BYPASS, DR_RESPONSE: ;
    endcase
  end

  // data registers share one shift path, cut at the selected length
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      dr_q <= '0;
    end else if (state_q == CAPTURE_DR) begin
      dr_q <= capture_value;
    end else if (state_q == SHIFT_DR) begin
      unique case (dr_select)
        DR_IDCODE: dr_q[IDCODE_DR_WIDTH-1:0] <= {tdi, dr_q[IDCODE_DR_WIDTH-1:1]};
        DR_CHALLENGE: dr_q[CHALLENGE_DR_WIDTH-1:0] <= {tdi, dr_q[CHALLENGE_DR_WIDTH-1:1]};
        DR_RESPONSE: dr_q[RESPONSE_DR_WIDTH-1:0] <= {tdi, dr_q[RESPONSE_DR_WIDTH-1:1]};
        DR_STATUS: dr_q[STATUS_WIDTH-1:0] <= {tdi, dr_q[STATUS_WIDTH-1:1]};
        DR_CONFIG: dr_q[CONFIG_DR_WIDTH-1:0] <= {tdi, dr_q[CONFIG_DR_WIDTH-1:1]};
        DR_BYPASS: dr_q[BYPASS_DR_WIDTH-1:0] <= tdi;
      endcase
    end
  end

  // tdo on the falling edge
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_q <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else begin
      tdo_oe_q <= (state_q == SHIFT_IR) || (state_q == SHIFT_DR);
      if (state_q == SHIFT_IR) begin
        tdo_q <= ir_shift_q[0];
      end else if (state_q == SHIFT_DR) begin
        tdo_q <= dr_q[0];
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  assign tdo = tdo_q;
  assign tdo_oe = tdo_oe_q;

  // command at update-dr
  always_comb begin
    cmd_o = '0;
    cmd_o.level = LEVEL_NONE;
    unique case (dr_select)
      DR_CHALLENGE: begin
        cmd_o.op = TAP_OP_CHALLENGE;
        cmd_o.level = level_e'(dr_q[CHALLENGE_LEVEL_LSB+:LEVEL_WIDTH]);
      end
      DR_RESPONSE: begin
        cmd_o.op   = TAP_OP_RESPONSE;
        cmd_o.data = dr_q[RESPONSE_DR_WIDTH-1:0];
      end
      DR_CONFIG: begin
        unique case (config_op_e'(dr_q[CONFIG_OP_WIDTH-1:0]))
          CONFIG_READ:  cmd_o.op = TAP_OP_CFG_READ;
          CONFIG_WRITE: cmd_o.op = TAP_OP_CFG_WRITE;
          CONFIG_ABORT: cmd_o.op = TAP_OP_ABORT;
          CONFIG_APPLY: cmd_o.op = TAP_OP_APPLY;
        endcase
        cmd_o.addr = dr_q[CONFIG_ADDR_LSB+:CFG_ADDR_WIDTH];
        cmd_o.data = TAG_WIDTH'(dr_q[CONFIG_DATA_LSB+:CFG_DATA_WIDTH]);
      end
      DR_BYPASS, DR_IDCODE, DR_STATUS: ;
    endcase
  end

  // a command meeting a system domain out of ready is refused here
  assign cmd_valid_o = command && sys_ready_i;

`ifndef SYNTHESIS
  tdo_enable_in_shift_only :
  assert property (@(posedge tck) disable iff (!trst_n)
      tdo_oe_q |-> (state_q == SHIFT_IR) || (state_q == SHIFT_DR));

  instruction_capture :
  assert property (@(posedge tck) disable iff (!trst_n)
      (state_q == CAPTURE_IR) |=> (ir_shift_q == IR_CAPTURE_VALUE));

  logic [IR_WIDTH-1:0] ir_shifted_q;

  always_ff @(posedge tck) begin
    ir_shifted_q <= {tdi, ir_shift_q[IR_WIDTH-1:1]};
  end

  // a trst_n pulse between two edges shows as tap_reset_o at the second
  instruction_length :
  assert property (@(posedge tck) disable iff (!trst_n)
      (state_q == SHIFT_IR) |=> tap_reset_o || (ir_shift_q == ir_shifted_q));

  one_command_per_update :
  assert property (@(posedge tck) disable iff (!trst_n)
      cmd_valid_o |-> (state_q == UPDATE_DR) ##1 !cmd_valid_o);

  reset_level_follows_state :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_reset_o == (state_q == TEST_LOGIC_RESET));
`endif

endmodule
