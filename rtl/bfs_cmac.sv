module bfs_cmac #(
    parameter type req_t = bfs_pkg::cmac_req_t,
    parameter type rsp_t = bfs_pkg::cmac_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // message requests
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,

    // engine through the arbiter
    output logic              aes_req_valid_o,
    input  logic              aes_req_ready_i,
    output bfs_pkg::aes_req_t aes_req_o,
    input  logic              aes_rsp_valid_i,
    input  bfs_pkg::aes_rsp_t aes_rsp_i
);

  localparam int unsigned BLOCK_WIDTH = bfs_pkg::BLOCK_WIDTH;
  localparam logic [7:0] PAD_BYTE = 8'h80;
  localparam logic [7:0] SUBKEY_POLY = 8'h87;
  // an idle engine gives the tag after 65 cycles, and client 1 can take the
  // engine twice just before this unit needs it, for 19 cycles each time
  localparam int unsigned RESPONSE_LIMIT = 103;

  typedef logic [BLOCK_WIDTH-1:0] block_t;

  // blocks sent to the engine, in this order
  typedef enum logic [1:0] {
    ISSUE_SUBKEY = 2'd0,
    ISSUE_FIRST  = 2'd1,
    ISSUE_LAST   = 2'd2,
    ISSUE_NONE   = 2'd3
  } issue_e;

  // engine results, in the same order
  typedef enum logic [1:0] {
    EXPECT_SUBKEY = 2'd0,
    EXPECT_FIRST  = 2'd1,
    EXPECT_TAG    = 2'd2,
    EXPECT_NONE   = 2'd3
  } expect_e;

  function automatic block_t gf_double(block_t value);
    return {value[BLOCK_WIDTH-2:0], 1'b0} ^ {{(BLOCK_WIDTH - 8) {1'b0}}, value[BLOCK_WIDTH-1] ? SUBKEY_POLY : 8'h00};
  endfunction

  // second block of the message with its 10* padding, the level as one byte
  function automatic block_t last_block(bfs_pkg::cmac_msg_e msg,
                                        logic [bfs_pkg::DEVICE_ID_WIDTH-1:0] device_id,
                                        bfs_pkg::level_e level);
    logic [7:0] level_byte;
    level_byte = 8'(level);
    if (msg == bfs_pkg::CMAC_MSG_RESPONSE) begin
      return {device_id, level_byte, PAD_BYTE, 48'h0};
    end
    return {level_byte, PAD_BYTE, 112'h0};
  endfunction

  logic ready_q;
  logic busy_q;
  issue_e issue_q;
  expect_e expect_q;
  logic rsp_valid_q;
  bfs_pkg::cmac_msg_e msg_q;

  block_t nonce_q;
  block_t chain_q;

  logic accept;
  logic issue_taken;
  logic tag_done;

  assign accept = req_valid_i && ready_q;
  assign issue_taken = aes_req_valid_o && aes_req_ready_i;
  assign tag_done = aes_rsp_valid_i && expect_q == EXPECT_TAG;

  // engine requests
  always_comb begin
    aes_req_valid_o = 1'b0;
    aes_req_o.key_select = msg_q == bfs_pkg::CMAC_MSG_RESPONSE ? bfs_pkg::KEY_TEST : bfs_pkg::KEY_SCAN;
    aes_req_o.block = '0;
    if (busy_q) begin
      case (issue_q)
        ISSUE_SUBKEY: begin
          aes_req_valid_o = 1'b1;
        end
        ISSUE_FIRST: begin
          aes_req_valid_o = 1'b1;
          aes_req_o.block = nonce_q;
        end
        ISSUE_LAST: begin
          aes_req_valid_o = expect_q == EXPECT_TAG;
          aes_req_o.block = chain_q;
        end
        ISSUE_NONE: ;
        default: ;
      endcase
    end
  end

  // sequence control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      busy_q <= 1'b0;
      issue_q <= ISSUE_NONE;
      expect_q <= EXPECT_NONE;
      rsp_valid_q <= 1'b0;
      msg_q <= bfs_pkg::CMAC_MSG_RESPONSE;
    end else begin
      rsp_valid_q <= tag_done;

      if (accept) begin
        ready_q <= 1'b0;
        busy_q <= 1'b1;
        issue_q <= ISSUE_SUBKEY;
        expect_q <= EXPECT_SUBKEY;
        msg_q <= req_i.msg;
      end else if (!busy_q) begin
        ready_q <= 1'b1;
      end

      if (issue_taken) begin
        case (issue_q)
          ISSUE_SUBKEY: issue_q <= ISSUE_FIRST;
          ISSUE_FIRST: issue_q <= ISSUE_LAST;
          ISSUE_LAST: issue_q <= ISSUE_NONE;
          ISSUE_NONE: issue_q <= ISSUE_NONE;
          default: issue_q <= ISSUE_NONE;
        endcase
      end

      if (aes_rsp_valid_i) begin
        case (expect_q)
          EXPECT_SUBKEY: expect_q <= EXPECT_FIRST;
          EXPECT_FIRST: expect_q <= EXPECT_TAG;
          EXPECT_TAG: begin
            expect_q <= EXPECT_NONE;
            busy_q   <= 1'b0;
            ready_q  <= 1'b1;
          end
          EXPECT_NONE: ;
          default: ;
        endcase
      end
    end
  end

  // The chain starts as the padded last block, and K2 and the first cipher block are folded
  // into it as they return, so the last engine input is ready once both are in. The tag is
  // cleared after its response cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonce_q <= '0;
      chain_q <= '0;
    end else if (accept) begin
      nonce_q <= req_i.nonce;
      chain_q <= last_block(req_i.msg, req_i.device_id, req_i.level);
    end else if (aes_rsp_valid_i) begin
      case (expect_q)
        EXPECT_SUBKEY: chain_q <= chain_q ^ gf_double(gf_double(aes_rsp_i.block));
        EXPECT_FIRST: chain_q <= chain_q ^ aes_rsp_i.block;
        EXPECT_TAG: chain_q <= aes_rsp_i.block;
        EXPECT_NONE: ;
        default: ;
      endcase
      if (expect_q == EXPECT_FIRST) nonce_q <= '0;
    end else if (rsp_valid_q) begin
      chain_q <= '0;
    end
  end

  assign req_ready_o = ready_q;
  assign rsp_valid_o = rsp_valid_q;

  always_comb begin
    rsp_o = '0;
    rsp_o.msg = msg_q;
    rsp_o.tag = rsp_valid_q ? chain_q : '0;
  end

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("cmac request changed before it was accepted");

  engine_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_req_valid_o && !aes_req_ready_i |=> aes_req_valid_o && $stable(
      aes_req_o
  ))
  else $error("cmac engine request changed before it was accepted");

  ready_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready_o |-> !busy_q)
  else $error("cmac ready while busy");

  // each result follows its own request
  subkey_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_rsp_valid_i && expect_q == EXPECT_SUBKEY |-> busy_q && issue_q != ISSUE_SUBKEY)
  else $error("cmac subkey result before its request");

  first_block_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_rsp_valid_i && expect_q == EXPECT_FIRST |-> busy_q && issue_q inside {ISSUE_LAST, ISSUE_NONE})
  else $error("cmac first block result before its request");

  tag_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_rsp_valid_i && expect_q == EXPECT_TAG |-> busy_q && issue_q == ISSUE_NONE)
  else $error("cmac tag before the last block was sent");

  tag_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##[1:RESPONSE_LIMIT] rsp_valid_o)
  else $error("cmac tag later than 103 cycles after the request");

  tag_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o |-> ready_q && !busy_q)
  else $error("cmac tag while a message is in progress");

  state_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rsp_valid_o
  ) && !$past(
      accept
  ) |-> chain_q == '0 && nonce_q == '0)
  else $error("cmac subkey or tag left after the response");

  // none of this unit's blocks is in the engine before the subkey or the last block, so a
  // refused request then waits for the other client
  cp_request_waits_for_engine :
  cover property (@(posedge clk) disable iff (!rst_n)
      aes_req_valid_o && !aes_req_ready_i && issue_q inside {ISSUE_SUBKEY, ISSUE_LAST});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
