module bfs_keystream_formal
  import bfs_pkg::*;
#(
    localparam cfg_t CFG = '{
        NUM_CHAINS: 64,
        NUM_CHANNELS: 2,
        MAX_CHAIN_LEN: 64,
        RS_T: CFG_DEFAULT.RS_T,
        CAPTURE_GROUPS: CFG_DEFAULT.CAPTURE_GROUPS,
        LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
        FLUSH_VERIFY: CFG_DEFAULT.FLUSH_VERIFY,
        GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
        SHIFT_DIV: CFG_DEFAULT.SHIFT_DIV,
        ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
        LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
        POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
        NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
        SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
        MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
        PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
        NUM_CORES: 4,
        MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS
    },
    localparam int unsigned CONTROL_BITS = butterfly_bits(CFG)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  KEY_WIDTH-1:0] session_key_i,
    input logic                   stage_i,
    input logic                   commit_i,
    input logic                   drop_i,
    input logic                   grant_i,
    input logic                   open_i,
    input logic                   aes_req_ready_i,
    input logic                   aes_rsp_valid_i,
    input logic [BLOCK_WIDTH-1:0] aes_rsp_block_i,
    input logic                   tick_take_i,
    input logic                   control_advance_i
);

  localparam int unsigned TICK_BITS = 2 * CFG.NUM_CHANNELS;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FLIGHT_DEPTH = 2;
  localparam int unsigned COUNTER_WIDTH = 64;
  localparam int unsigned COUNTER_LOW = 32;
  localparam int unsigned STREAM_BIT = 120;

  typedef logic [COUNTER_WIDTH-1:0] counter_t;

  logic aes_req_valid;
  aes_req_t aes_req;
  logic [KEY_WIDTH-1:0] key;
  logic tick_valid;
  logic [TICK_BITS-1:0] tick_bits;
  logic [CONTROL_BITS-1:0] control;
  logic control_ready;

  bfs_keystream #(
      .CFG(CFG)
  ) u_keystream (
      .clk              (clk),
      .rst_n            (rst_n),
      .session_key_i    (session_key_i),
      .stage_i          (stage_i),
      .commit_i         (commit_i),
      .drop_i           (drop_i),
      .grant_i          (grant_i),
      .open_i           (open_i),
      .aes_req_valid_o  (aes_req_valid),
      .aes_req_ready_i  (aes_req_ready_i),
      .aes_req_o        (aes_req),
      .aes_rsp_valid_i  (aes_rsp_valid_i),
      .aes_rsp_i        ('{block: aes_rsp_block_i}),
      .key_o            (key),
      .tick_valid_o     (tick_valid),
      .tick_bits_o      (tick_bits),
      .tick_take_i      (tick_take_i),
      .control_o        (control),
      .control_ready_o  (control_ready),
      .control_advance_i(control_advance_i)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // engine: at most two blocks in flight, results in order; a session key is never zero
  logic issue;
  logic [1:0] flight_q;

  assign issue = aes_req_valid && aes_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + 2'(issue) - 2'(aes_rsp_valid_i);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!aes_req_ready_i || flight_q < 2'(FLIGHT_DEPTH));
      assume (!aes_rsp_valid_i || flight_q != '0);
      assume (session_key_i != '0);
      // a counter never wraps: 2^64 blocks take some 10^13 seconds
      assume (u_keystream.counter_q[0] != '1 && u_keystream.counter_q[1] != '1);
      // the scan port takes only what is offered
      assume (!tick_take_i || tick_valid);
      assume (!control_advance_i || control_ready);
    end
  end

  // one key: from the cycle key_o takes a value until it changes
  logic [KEY_WIDTH-1:0] key_q;
  logic new_key;
  logic keyed_issue;
  logic stream;
  counter_t count;
  logic seen_q[2];
  counter_t last_q[2];

  assign new_key = key != key_q;
  assign keyed_issue = issue && key != '0;
  assign stream = aes_req.block[STREAM_BIT];
  assign count = aes_req.block[COUNTER_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= '0;
      seen_q[0] <= 1'b0;
      seen_q[1] <= 1'b0;
      last_q[0] <= '0;
      last_q[1] <= '0;
    end else begin
      key_q <= key;
      for (int unsigned index = 0; index < 2; index++) begin
        if (keyed_issue && stream == 1'(index)) begin
          seen_q[index] <= 1'b1;
          last_q[index] <= count;
        end else if (new_key) begin
          seen_q[index] <= 1'b0;
        end
      end
    end
  end

  // no counter value twice under one key
  counter_issue_unique_a :
  assert property (@(posedge clk) !rst_n || !keyed_issue || new_key || !seen_q[stream] ||
                   count > last_q[stream]);

  // lemmas: a raised request carries the current counter, and the counter of each stream
  // (with its pending carry) lies above the last block issued under the key
  logic [COUNTER_WIDTH-1:0] next_count[2];

  for (genvar index = 0; index < 2; index++) begin : g_next
    assign next_count[index] = u_keystream.counter_q[index] +
        (COUNTER_WIDTH'(u_keystream.carry_q[index]) << COUNTER_LOW);
  end

  request_counter_a :
  assert property (@(posedge clk) !rst_n || !u_keystream.req_valid_q || u_keystream.drain_q ||
                   (u_keystream.carry_q == '0 &&
                    u_keystream.req_counter_q == u_keystream.counter_q[u_keystream.req_stream_q]));

  counter_above_a :
  assert property (@(posedge clk) !rst_n || key == '0 || new_key ||
                   ((!seen_q[0] || last_q[0] < next_count[0]) &&
                    (!seen_q[1] || last_q[1] < next_count[1])));

  // every key and stream register is zero after a clear
  logic clear;
  logic clear_q;

  assign clear = (!grant_i && !open_i) || drop_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  cleared_a :
  assert property (@(posedge clk) !rst_n || !clear_q ||
                   (u_keystream.key_q == '0 && key == '0 && u_keystream.counter_q[0] == '0 &&
                    u_keystream.counter_q[1] == '0 && u_keystream.fifo_q[0] == '0 &&
                    u_keystream.fifo_q[1] == '0 && u_keystream.fifo_q[2] == '0 &&
                    u_keystream.fifo_q[3] == '0 && u_keystream.fifo_count_q == '0 &&
                    tick_bits == '0 && !tick_valid && u_keystream.staging_q == '0 &&
                    u_keystream.next_q == '0 && control == '0 && !control_ready));

  // the fifo neither overflows nor underflows
  fifo_push_a :
  assert property (@(posedge clk) !rst_n || !u_keystream.fifo_push ||
                   u_keystream.fifo_count_q < 3'(FIFO_DEPTH));

  fifo_pop_a :
  assert property (@(posedge clk) !rst_n || !u_keystream.fifo_pop || u_keystream.fifo_count_q != '0);

  fifo_count_a :
  assert property (@(posedge clk) !rst_n || u_keystream.fifo_count_q <= 3'(FIFO_DEPTH));

endmodule
