module bfs_aes (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid_i,
    output logic                            in_ready_o,
    input  logic [  bfs_pkg::KEY_WIDTH-1:0] key_i,
    input  logic [bfs_pkg::BLOCK_WIDTH-1:0] block_i,
    output logic                            out_valid_o,
    output logic [bfs_pkg::BLOCK_WIDTH-1:0] out_block_o
);

  localparam int unsigned BLOCK_BYTES = bfs_pkg::BLOCK_WIDTH / 8;
  localparam int unsigned WORD_WIDTH = 32;
  localparam int BLOCK_MSB = int'(bfs_pkg::BLOCK_WIDTH) - 1;
  localparam int WORD_MSB = int'(WORD_WIDTH) - 1;
  localparam int unsigned ROWS = 4;
  localparam int unsigned ROUNDS = 10;
  localparam int unsigned ROUND_WIDTH = 4;
  localparam int unsigned INTERVAL = 2 * ROUNDS;
  localparam int unsigned LATENCY = INTERVAL + 1;
  localparam logic [ROUND_WIDTH-1:0] FIRST_ROUND = ROUND_WIDTH'(1);
  localparam logic [ROUND_WIDTH-1:0] LAST_ROUND = ROUND_WIDTH'(ROUNDS);

  typedef logic [7:0] byte_t;
  typedef logic [WORD_WIDTH-1:0] word_t;
  typedef logic [bfs_pkg::BLOCK_WIDTH-1:0] block_t;

  typedef enum logic {
    STEP_SUBSTITUTE = 1'b0,
    STEP_MIX        = 1'b1
  } step_e;

  // byte i of a block sits in bits 127-8i downto 120-8i
  function automatic byte_t get_byte(block_t block, int unsigned index);
    return block[bfs_pkg::BLOCK_WIDTH-1-8*index-:8];
  endfunction

  function automatic byte_t xtime(byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic word_t mix_column(word_t column);
    byte_t a0, a1, a2, a3;
    a0 = column[31:24];
    a1 = column[23:16];
    a2 = column[15:8];
    a3 = column[7:0];
    return {
      xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3,
      a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3,
      a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3,
      xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3)
    };
  endfunction

  function automatic block_t shift_rows(block_t block);
    block_t result;
    for (int unsigned column = 0; column < ROWS; column++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        result[bfs_pkg::BLOCK_WIDTH-1-8*(row+ROWS*column)-:8] =
            get_byte(block, row + ROWS * ((column + row) % ROWS));
      end
    end
    return result;
  endfunction

  function automatic block_t mix_columns(block_t block);
    block_t result;
    for (int unsigned column = 0; column < ROWS; column++) begin
      result[bfs_pkg::BLOCK_WIDTH-1-WORD_WIDTH*column-:WORD_WIDTH] =
          mix_column(block[bfs_pkg::BLOCK_WIDTH-1-WORD_WIDTH*column-:WORD_WIDTH]);
    end
    return result;
  endfunction

  function automatic byte_t round_constant(logic [ROUND_WIDTH-1:0] round);
    case (round)
      4'd1: return 8'h01;
      4'd2: return 8'h02;
      4'd3: return 8'h04;
      4'd4: return 8'h08;
      4'd5: return 8'h10;
      4'd6: return 8'h20;
      4'd7: return 8'h40;
      4'd8: return 8'h80;
      4'd9: return 8'h1b;
      4'd10: return 8'h36;
      default: return 8'h00;
    endcase
  endfunction

  logic ready_q;
  logic busy_q;
  logic [ROUND_WIDTH-1:0] round_q;
  step_e step_q;
  logic out_valid_q;

  block_t state_q;
  block_t round_key_q;
  word_t subword_q;
  block_t out_block_q;

  logic accept;
  logic last_round;
  logic substitute_step;
  logic mix_step;
  block_t substituted;
  word_t key_substituted;
  word_t rotated_word;
  word_t key_temp;
  word_t next_word0;
  word_t next_word1;
  word_t next_word2;
  word_t next_word3;
  block_t next_round_key;
  block_t shifted;
  block_t mixed;

  assign accept = in_valid_i && ready_q;
  assign last_round = round_q == LAST_ROUND;
  assign substitute_step = busy_q && step_q == STEP_SUBSTITUTE;
  assign mix_step = busy_q && step_q == STEP_MIX;

  // sub bytes
  for (genvar index = 0; index < BLOCK_BYTES; index++) begin : g_state_sbox
    bfs_aes_sbox u_sbox (
        .data_i(state_q[BLOCK_MSB-8*index-:8]),
        .data_o(substituted[BLOCK_MSB-8*index-:8])
    );
  end

  // key schedule, rot word and sub word of the last column
  assign rotated_word = {round_key_q[23:0], round_key_q[31:24]};

  for (genvar index = 0; index < ROWS; index++) begin : g_key_sbox
    bfs_aes_sbox u_sbox (
        .data_i(rotated_word[WORD_MSB-8*index-:8]),
        .data_o(key_substituted[WORD_MSB-8*index-:8])
    );
  end

  assign key_temp = subword_q ^ {round_constant(round_q), 24'h000000};
  assign next_word0 = round_key_q[127:96] ^ key_temp;
  assign next_word1 = round_key_q[95:64] ^ next_word0;
  assign next_word2 = round_key_q[63:32] ^ next_word1;
  assign next_word3 = round_key_q[31:0] ^ next_word2;
  assign next_round_key = {next_word0, next_word1, next_word2, next_word3};

  // shift rows, mix columns
  assign shifted = shift_rows(state_q);
  assign mixed = mix_columns(shifted);

  // round control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      busy_q <= 1'b0;
      round_q <= '0;
      step_q <= STEP_SUBSTITUTE;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= mix_step && last_round;

      if (accept) begin
        ready_q <= 1'b0;
        busy_q  <= 1'b1;
        round_q <= FIRST_ROUND;
        step_q  <= STEP_SUBSTITUTE;
      end else if (substitute_step) begin
        step_q <= STEP_MIX;
        if (last_round) begin
          ready_q <= 1'b1;
        end
      end else if (mix_step) begin
        step_q <= STEP_SUBSTITUTE;
        if (last_round) begin
          busy_q <= 1'b0;
        end else begin
          round_q <= round_q + 1'b1;
        end
      end else begin
        ready_q <= 1'b1;
      end
    end
  end

  // datapath, with no key material left once a block is out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      round_key_q <= '0;
      subword_q <= '0;
    end else if (accept) begin
      state_q <= block_i ^ key_i;
      round_key_q <= key_i;
    end else if (substitute_step) begin
      state_q   <= substituted;
      subword_q <= key_substituted;
    end else if (mix_step && !last_round) begin
      state_q <= mixed ^ next_round_key;
      round_key_q <= next_round_key;
    end else if (mix_step) begin
      state_q <= '0;
      round_key_q <= '0;
      subword_q <= '0;
    end
  end

  // The last round skips mix columns and lands in its own register, so the next block can
  // load the state in the same cycle. The result is held for its valid cycle only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_block_q <= '0;
    end else if (mix_step && last_round) begin
      out_block_q <= shifted ^ next_round_key;
    end else if (out_valid_q) begin
      out_block_q <= '0;
    end
  end

  assign in_ready_o  = ready_q;
  assign out_valid_o = out_valid_q;
  assign out_block_o = out_block_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  logic [bfs_pkg::KEY_WIDTH+bfs_pkg::BLOCK_WIDTH-1:0] input_word;
  assign input_word = {key_i, block_i};

  input_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      input_word
  ))
  else $error("aes input changed before it was accepted");

  initiation_interval_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |=> !in_ready_o [* (INTERVAL - 1)] ##1 in_ready_o)
  else $error("aes initiation interval is not 20 cycles");

  result_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##LATENCY out_valid_o)
  else $error("aes result missing 21 cycles after accept");

  // the check looks back over one whole block, a 21-deep history in simulation only
  /* verilator lint_off TICKCOUNT */
  result_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> $past(accept, LATENCY))
  else $error("aes result without a block accepted 21 cycles before");
  /* verilator lint_on TICKCOUNT */

  ready_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_ready_o |-> !busy_q || (mix_step && last_round))
  else $error("aes ready while a block is in flight");

  state_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q && !$past(
      accept
  ) |-> state_q == '0 && round_key_q == '0 && subword_q == '0)
  else $error("aes round key or state left after a block");

  result_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid_o |-> out_block_o == '0)
  else $error("aes result held after its valid cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
