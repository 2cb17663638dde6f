module bfs_aes_arbiter #(
    parameter type req_t = bfs_pkg::aes_req_t,
    parameter type rsp_t = bfs_pkg::aes_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // client 0, the CMAC sequencer, wins
    input  logic client0_req_valid_i,
    output logic client0_req_ready_o,
    input  req_t client0_req_i,
    output logic client0_rsp_valid_o,
    output rsp_t client0_rsp_o,

    // client 1, the keystream
    input  logic client1_req_valid_i,
    output logic client1_req_ready_o,
    input  req_t client1_req_i,
    output logic client1_rsp_valid_o,
    output rsp_t client1_rsp_o,

    // keys
    input logic [bfs_pkg::KEY_WIDTH-1:0] test_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] scan_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] session_key_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] puf_key_i,

    // engine
    output logic                            aes_in_valid_o,
    input  logic                            aes_in_ready_i,
    output logic [  bfs_pkg::KEY_WIDTH-1:0] aes_key_o,
    output logic [bfs_pkg::BLOCK_WIDTH-1:0] aes_block_o,
    input  logic                            aes_out_valid_i,
    input  logic [bfs_pkg::BLOCK_WIDTH-1:0] aes_out_block_i
);

  localparam int unsigned CLIENTS = 2;
  localparam int unsigned CLIENT_WIDTH = unsigned'($clog2(CLIENTS));
  // latency 21 against an interval of 20 leaves at most two blocks in flight
  localparam int unsigned OWNER_DEPTH = 2;
  localparam int unsigned SLOT_WIDTH = unsigned'($clog2(OWNER_DEPTH));
  localparam int unsigned COUNT_WIDTH = unsigned'($clog2(OWNER_DEPTH + 1));

  typedef logic [CLIENT_WIDTH-1:0] client_t;

  logic [CLIENTS-1:0] req_valid;
  logic [CLIENTS-1:0] req_ready;
  req_t [CLIENTS-1:0] req;
  logic [CLIENTS-1:0] rsp_valid;
  rsp_t [CLIENTS-1:0] rsp;

  client_t chosen;
  req_t selected;
  logic any_valid;
  logic issue;

  client_t owner_q[OWNER_DEPTH];
  logic [SLOT_WIDTH-1:0] write_slot_q;
  logic [SLOT_WIDTH-1:0] read_slot_q;
  logic [COUNT_WIDTH-1:0] count_q;

  assign req_valid = {client1_req_valid_i, client0_req_valid_i};
  assign req = {client1_req_i, client0_req_i};
  assign client0_req_ready_o = req_ready[0];
  assign client1_req_ready_o = req_ready[1];
  assign client0_rsp_valid_o = rsp_valid[0];
  assign client1_rsp_valid_o = rsp_valid[1];
  assign client0_rsp_o = rsp[0];
  assign client1_rsp_o = rsp[1];

  // fixed priority
  always_comb begin
    chosen = '0;
    for (int unsigned client = CLIENTS; client > 0; client--) begin
      if (req_valid[client-1]) begin
        chosen = client_t'(client - 1);
      end
    end
  end

  assign any_valid = |req_valid;
  assign selected = req[chosen];

  // the engine's ready is a register, so offering a block only while it is
  // high keeps the offer stable and lets client 0 overtake a waiting client 1
  assign aes_in_valid_o = aes_in_ready_i && any_valid;
  assign issue = aes_in_valid_o;

  always_comb begin
    req_ready = '0;
    req_ready[chosen] = aes_in_ready_i;
  end

  // key select
  always_comb begin
    case (selected.key_select)
      bfs_pkg::KEY_TEST: aes_key_o = test_key_i;
      bfs_pkg::KEY_SCAN: aes_key_o = scan_key_i;
      bfs_pkg::KEY_SESSION: aes_key_o = session_key_i;
      bfs_pkg::KEY_PUF: aes_key_o = puf_key_i;
      default: aes_key_o = '0;
    endcase
  end

  assign aes_block_o = selected.block;

  // owner of each block in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < OWNER_DEPTH; slot++) begin
        owner_q[slot] <= '0;
      end
      write_slot_q <= '0;
      read_slot_q <= '0;
      count_q <= '0;
    end else begin
      if (issue) begin
        owner_q[write_slot_q] <= chosen;
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (aes_out_valid_i) begin
        read_slot_q <= read_slot_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(issue) - COUNT_WIDTH'(aes_out_valid_i);
    end
  end

  // response routing
  always_comb begin
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      rsp_valid[client] = aes_out_valid_i && owner_q[read_slot_q] == client_t'(client);
      rsp[client] = '0;
      rsp[client].block = rsp_valid[client] ? aes_out_block_i : '0;
    end
  end

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_check
    client_request_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[client] && !req_ready[client] |=> req_valid[client] && $stable(
        req[client]
    ))
    else $error("aes client %0d changed its request before it was accepted", client);
  end

  offer_while_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) aes_in_valid_o |-> aes_in_ready_i)
  else $error("aes block offered while the engine was not ready");

  in_flight_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> count_q < COUNT_WIDTH'(OWNER_DEPTH))
  else $error("more than two aes blocks in flight");

  result_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n) aes_out_valid_i |-> count_q != '0)
  else $error("aes result without an owner");

  key_select_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !$isunknown(selected.key_select))
  else $error("aes request with an unknown key select");

  single_result_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid))
  else $error("aes result routed to two clients");

  // reference order of the blocks in flight, by client
  client_t issued_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q.delete();
    end else begin
      if (aes_out_valid_i && issued_q.size() != 0) void'(issued_q.pop_front());
      if (issue) issued_q.push_back(chosen);
    end
  end

  // each result goes to the client that asked, in order, none lost or repeated
  result_to_requester_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_out_valid_i |-> issued_q.size() != 0 && rsp_valid == CLIENTS'(1) << issued_q[0]);

  client0_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue && req_valid[0] |-> chosen == '0);

  cp_cmac_and_keystream_together :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid == '1);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
