module bfs_sample_core #(
    parameter int unsigned NUM_CHAINS = 256,
    parameter int unsigned CHAIN_LENGTH = 32,
    parameter int unsigned CAPTURE_GROUPS = 4,
    parameter bit FAULT_INJECTION = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [    NUM_CHAINS-1:0] chain_in,
    output logic [    NUM_CHAINS-1:0] chain_out,
    input  logic                      scan_enable,
    input  logic [CAPTURE_GROUPS-1:0] clock_enable,
    input  logic                      quiesce_req,
    output logic                      quiesce_ack,
    input  logic                      mission_valid,
    output logic                      mission_ready,
    input  logic [              31:0] mission_data,
    input  logic                      secret_load,
    input  logic [             127:0] secret_data,
    output logic                      result_valid,
    output logic [              31:0] result,
    input  logic [    NUM_CHAINS-1:0] stuck_mask,
    input  logic [    NUM_CHAINS-1:0] stuck_value
);

  localparam int unsigned WORD_WIDTH = 32;
  localparam int unsigned HALF_WIDTH = WORD_WIDTH / 2;
  localparam int unsigned SECRET_WIDTH = 128;
  localparam int unsigned SECRET_WORDS = SECRET_WIDTH / WORD_WIDTH;
  localparam int unsigned COUNT_WIDTH = 8;
  localparam int unsigned TAG_WIDTH = 8;
  localparam logic [WORD_WIDTH-1:0] CRC_POLY = 32'h04C1_1DB7;

  localparam int unsigned CELLS = NUM_CHAINS * CHAIN_LENGTH;
  localparam int unsigned STUCK_CELL = CHAIN_LENGTH / 2;

  typedef enum logic [2:0] {
    STATE_IDLE       = 3'd0,
    STATE_MULTIPLY   = 3'd1,
    STATE_ACCUMULATE = 3'd2,
    STATE_CHECK      = 3'd3
  } state_e;

  // mission flops in the low cells
  typedef struct packed {
    logic quiesce_ack;
    logic result_valid;
    logic [WORD_WIDTH-1:0] result;
    logic above;
    logic match;
    logic [COUNT_WIDTH-1:0] count;
    logic [SECRET_WIDTH-1:0] secret;
    logic [WORD_WIDTH-1:0] crc;
    logic [WORD_WIDTH-1:0] accum;
    logic [WORD_WIDTH-1:0] product;
    logic [WORD_WIDTH-1:0] operand;
    state_e state;
  } mission_t;

  localparam int unsigned MISSION_BITS = $bits(mission_t);
  localparam int unsigned FILLER_BITS = CELLS - MISSION_BITS;
  localparam int unsigned FILLER_REPEATS = FILLER_BITS / MISSION_BITS + 1;

  function automatic logic [WORD_WIDTH-1:0] crc_word(logic [WORD_WIDTH-1:0] crc,
                                                     logic [WORD_WIDTH-1:0] data);
    logic [WORD_WIDTH-1:0] value;
    value = crc;
    for (int bit_index = WORD_WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (value[WORD_WIDTH-1] ^ data[bit_index]) begin
        value = {value[WORD_WIDTH-2:0], 1'b0} ^ CRC_POLY;
      end else begin
        value = {value[WORD_WIDTH-2:0], 1'b0};
      end
    end
    return value;
  endfunction

  logic [CELLS-1:0] cell_q;
  logic [CELLS-1:0] cell_d;
  logic [CELLS-1:0] cell_enable;
  logic [CELLS-1:0] shift_d;
  logic [CELLS-1:0] capture_d;
  logic [NUM_CHAINS-1:0] stuck_select;

  logic [MISSION_BITS-1:0] mission_bits;
  logic [MISSION_BITS-1:0] mix_source;
  logic [MISSION_BITS-1:0] gate_source;
  logic [FILLER_BITS-1:0] hold_taps;
  logic [FILLER_BITS-1:0] mix_taps;
  logic [FILLER_BITS-1:0] gate_taps;

  mission_t mission_q;
  mission_t mission_d;
  logic accept;
  logic [$clog2(SECRET_WORDS)-1:0] key_index;
  logic [WORD_WIDTH-1:0] key_word;
  logic [WORD_WIDTH-1:0] accum_sum;
  logic [WORD_WIDTH-1:0] multiplicand;
  logic [WORD_WIDTH-1:0] multiplier;
  logic above;
  logic match;

  assign mission_q = mission_t'(mission_bits);

  // mission interface
  assign mission_ready = (mission_q.state == STATE_IDLE) && !quiesce_req && !mission_q.quiesce_ack;
  assign accept = mission_valid && mission_ready;
  assign quiesce_ack = mission_q.quiesce_ack;
  assign result_valid = mission_q.result_valid;
  assign result = mission_q.result;

  // datapath
  assign key_index = mission_q.count[$clog2(SECRET_WORDS)-1:0];
  assign key_word = mission_q.secret[{key_index, {$clog2(WORD_WIDTH) {1'b0}}}+:WORD_WIDTH];
  assign multiplicand = WORD_WIDTH'(mission_q.operand[HALF_WIDTH-1:0]);
  assign multiplier = WORD_WIDTH'(mission_q.operand[WORD_WIDTH-1:HALF_WIDTH] ^ key_word[HALF_WIDTH-1:0]);
  assign accum_sum = mission_q.accum + mission_q.product;
  assign above = mission_q.accum > key_word;
  assign match = mission_q.crc[TAG_WIDTH-1:0] == key_word[WORD_WIDTH-1-:TAG_WIDTH];

  always_comb begin
    mission_d = mission_q;
    mission_d.result_valid = 1'b0;

    case (mission_q.state)
      STATE_IDLE: begin
        if (accept && secret_load) begin
          mission_d.secret = secret_data;
        end else if (accept) begin
          mission_d.operand = mission_data;
          mission_d.state   = STATE_MULTIPLY;
        end
      end

      STATE_MULTIPLY: begin
        mission_d.product = multiplicand * multiplier;
        mission_d.crc = crc_word(mission_q.crc, mission_q.operand ^ key_word);
        mission_d.state = STATE_ACCUMULATE;
      end

      STATE_ACCUMULATE: begin
        mission_d.accum = accum_sum;
        mission_d.state = STATE_CHECK;
      end

      STATE_CHECK: begin
        mission_d.above = above;
        mission_d.match = match;
        mission_d.result = mission_q.accum
                         ^ {mission_q.crc[HALF_WIDTH-1:0], mission_q.crc[WORD_WIDTH-1:HALF_WIDTH]}
                         ^ {{(WORD_WIDTH - 2) {1'b0}}, above, match};
        mission_d.count = mission_q.count + 1'b1;
        mission_d.result_valid = 1'b1;
        mission_d.state = STATE_IDLE;
      end

      default: begin
        mission_d.state = STATE_IDLE;
      end
    endcase

    mission_d.quiesce_ack = quiesce_req && (mission_q.state == STATE_IDLE);
  end

  assign capture_d[MISSION_BITS-1:0] = mission_d;

  // filler cells
  // every term is zero in the all-zero state, so fillers leave reset only through mission activity
  assign mission_bits = cell_q[MISSION_BITS-1:0];
  assign mix_source = {mission_bits[0], mission_bits[MISSION_BITS-1:1]};
  assign gate_source = {mission_bits[2:0], mission_bits[MISSION_BITS-1:3]};
  assign hold_taps = FILLER_BITS'({FILLER_REPEATS{mission_bits}});
  assign mix_taps = FILLER_BITS'({FILLER_REPEATS{mix_source}});
  assign gate_taps = FILLER_BITS'({FILLER_REPEATS{gate_source}});

  assign capture_d[CELLS-1:MISSION_BITS] = cell_q[CELLS-2:MISSION_BITS-1]
                                         ^ (cell_q[CELLS-1:MISSION_BITS] & hold_taps)
                                         ^ (mix_taps & ~gate_taps);

  // scan path
  if (FAULT_INJECTION) begin : g_stuck
    assign stuck_select = stuck_mask;
  end else begin : g_no_stuck
    assign stuck_select = '0;
  end

  always_comb begin
    shift_d = {cell_q[CELLS-NUM_CHAINS-1:0], chain_in};
    shift_d[STUCK_CELL*NUM_CHAINS+:NUM_CHAINS] =
        (shift_d[STUCK_CELL*NUM_CHAINS+:NUM_CHAINS] & ~stuck_select) | (stuck_value & stuck_select);
  end

  assign chain_out = cell_q[CELLS-1-:NUM_CHAINS];

  // capture groups
  // cell (chain j, position p) is flat index p x NUM_CHAINS + j, so its group is the index mod the group count
  assign cell_enable = {(CELLS / CAPTURE_GROUPS) {clock_enable}};
  assign cell_d = scan_enable ? shift_d : capture_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_q <= '0;
    end else begin
      cell_q <= (cell_d & cell_enable) | (cell_q & ~cell_enable);
    end
  end

`ifndef SYNTHESIS
  logic mission_mode;
  logic mission_settled;
  logic [3:0] mission_cycles;
  logic quiesce_req_q;

  initial begin
    assert (CELLS > MISSION_BITS && NUM_CHAINS % CAPTURE_GROUPS == 0 && CHAIN_LENGTH >= 2)
    else $fatal(1, "core too small for its mission flops");
  end

  // quiesce checks run only after some cycles of undisturbed mission clocking
  assign mission_mode = !scan_enable && &clock_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_req_q <= 1'b0;
    end else begin
      quiesce_req_q <= quiesce_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mission_cycles <= '0;
    end else if (!mission_mode) begin
      mission_cycles <= '0;
    end else if (mission_cycles != '1) begin
      mission_cycles <= mission_cycles + 1'b1;
    end
  end

  assign mission_settled = mission_mode && mission_cycles == '1;

  assert property (@(posedge clk) disable iff (!mission_settled)
      quiesce_req && !quiesce_req_q |-> ##[1:8] quiesce_ack);
  assert property (@(posedge clk) disable iff (!mission_settled)
      quiesce_req && quiesce_ack |=> quiesce_ack);
  assert property (@(posedge clk) disable iff (!mission_settled) !quiesce_req |=> !quiesce_ack);
  assert property (@(posedge clk) accept |-> !quiesce_req && !quiesce_ack);
  assert property (@(posedge clk) disable iff (!mission_settled)
      mission_q.state inside {STATE_IDLE, STATE_MULTIPLY, STATE_ACCUMULATE, STATE_CHECK});
`endif

endmodule
