module bfs_arbiter_formal
  import bfs_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [1:0]        request_i,
    input key_select_e [1:0] key_select_i,
    input logic              engine_ready_i,
    input logic              engine_done_i
);

  localparam int unsigned CLIENTS = 2;
  localparam int unsigned SEQUENCE_WIDTH = 3;
  localparam int unsigned ENGINE_DEPTH = 2;

  typedef logic [SEQUENCE_WIDTH-1:0] sequence_t;

  // the block names its client and its place in that client's stream
  typedef struct packed {
    key_select_e key_select;
    struct packed {
      logic client;
      sequence_t index;
    } block;
  } request_t;

  typedef struct packed {logic [SEQUENCE_WIDTH:0] block;} response_t;

  logic      [CLIENTS-1:0] ready;
  request_t  [CLIENTS-1:0] request;
  logic      [CLIENTS-1:0] response_valid;
  response_t [CLIENTS-1:0] response;

  logic                    engine_valid;
  logic                    engine_ready;
  logic [  KEY_WIDTH-1:0]  engine_key;
  logic [BLOCK_WIDTH-1:0]  engine_block;
  logic                    engine_done;
  logic [BLOCK_WIDTH-1:0]  engine_result;

  // four distinct keys, told apart by their low bits
  localparam logic [KEY_WIDTH-1:0] TEST_KEY = KEY_WIDTH'(1);
  localparam logic [KEY_WIDTH-1:0] SCAN_KEY = KEY_WIDTH'(2);
  localparam logic [KEY_WIDTH-1:0] SESSION_KEY = KEY_WIDTH'(3);
  localparam logic [KEY_WIDTH-1:0] PUF_KEY = KEY_WIDTH'(4);

  function automatic logic [KEY_WIDTH-1:0] key_of(key_select_e key_select);
    case (key_select)
      KEY_TEST: return TEST_KEY;
      KEY_SCAN: return SCAN_KEY;
      KEY_SESSION: return SESSION_KEY;
      default: return PUF_KEY;
    endcase
  endfunction

  bfs_aes_arbiter #(
      .req_t(request_t),
      .rsp_t(response_t)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .client0_req_valid_i(request_i[0]),
      .client0_req_ready_o(ready[0]),
      .client0_req_i      (request[0]),
      .client0_rsp_valid_o(response_valid[0]),
      .client0_rsp_o      (response[0]),
      .client1_req_valid_i(request_i[1]),
      .client1_req_ready_o(ready[1]),
      .client1_req_i      (request[1]),
      .client1_rsp_valid_o(response_valid[1]),
      .client1_rsp_o      (response[1]),
      .test_key_i         (TEST_KEY),
      .scan_key_i         (SCAN_KEY),
      .session_key_i      (SESSION_KEY),
      .puf_key_i          (PUF_KEY),
      .aes_in_valid_o     (engine_valid),
      .aes_in_ready_i     (engine_ready),
      .aes_key_o          (engine_key),
      .aes_block_o        (engine_block),
      .aes_out_valid_i    (engine_done),
      .aes_out_block_i    (engine_result)
  );

  // reset at the start
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // clients: a request is held with its key until it is taken
  sequence_t [CLIENTS-1:0] sent_q;
  sequence_t [CLIENTS-1:0] received_q;
  logic [CLIENTS-1:0] waiting_q;
  key_select_e [CLIENTS-1:0] waiting_key_q;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign request[c].key_select = key_select_i[c];
    assign request[c].block.client = 1'(c);
    assign request[c].block.index = sent_q[c];

    always_comb begin
      if (waiting_q[c]) assume (request_i[c] && key_select_i[c] == waiting_key_q[c]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q[c] <= '0;
        received_q[c] <= '0;
        waiting_q[c] <= 1'b0;
        waiting_key_q[c] <= KEY_TEST;
      end else begin
        if (request_i[c] && ready[c]) sent_q[c] <= sent_q[c] + 1'b1;
        if (response_valid[c]) received_q[c] <= received_q[c] + 1'b1;
        waiting_q[c] <= request_i[c] && !ready[c];
        waiting_key_q[c] <= key_select_i[c];
      end
    end
  end

  // engine: in order, at most two blocks in flight, free latency
  logic [BLOCK_WIDTH-1:0] flight_q[ENGINE_DEPTH];
  logic [1:0] flight_count_q;

  assign engine_ready = engine_ready_i && flight_count_q < 2'(ENGINE_DEPTH);
  assign engine_done = engine_done_i && flight_count_q != '0;
  assign engine_result = flight_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q[0] <= '0;
      flight_q[1] <= '0;
      flight_count_q <= '0;
    end else begin
      if (engine_done) flight_q[0] <= flight_q[1];
      if (engine_valid && engine_ready) begin
        if (engine_done) flight_q[flight_count_q-1] <= engine_block;
        else flight_q[flight_count_q[0]] <= engine_block;
      end
      flight_count_q <= flight_count_q + 2'(engine_valid && engine_ready) - 2'(engine_done);
    end
  end

  // every response goes to its own client, in order, none lost or repeated
  for (genvar c = 0; c < CLIENTS; c++) begin : g_check
    always_ff @(posedge clk) begin
      if (rst_n && response_valid[c]) begin
        assert (response[c].block == {1'(c), received_q[c]});
      end
      if (rst_n && flight_count_q == '0) assert (received_q[c] == sent_q[c]);
    end
  end

  // the block goes out with the key its client chose, client 0 first
  always_ff @(posedge clk) begin
    if (rst_n && engine_valid && engine_ready) begin
      if (ready[0] && request_i[0]) assert (engine_key == key_of(key_select_i[0]));
      if (ready[1] && request_i[1]) assert (engine_key == key_of(key_select_i[1]));
      assert ((ready[1] && request_i[1]) != (ready[0] && request_i[0]));
      if (request_i[0]) assert (ready[0]);
    end
  end

  // a block is offered to the engine only while the engine takes it, for any ready sequence
  always_ff @(posedge clk) begin
    if (rst_n && engine_valid) assert (engine_ready);
  end

`ifdef REACH
  // the checks above are not vacuous
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (request_i == 2'b11 && engine_ready);
      cover (engine_valid && engine_ready && key_select_i[0] == KEY_PUF && request_i[0]);
      cover (engine_valid && engine_ready && key_select_i[1] == KEY_PUF && request_i[1]);
      cover (flight_count_q == 2'(ENGINE_DEPTH) && response_valid[1] && received_q[1] == 3'd2);
      cover (response_valid[0] && received_q[0] == 3'd2 && received_q[1] == 3'd2);
    end
  end
`endif

endmodule
