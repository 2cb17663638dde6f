module bfs_cmac #(
    parameter type req_t = bfs_pkg::cmac_req_t,
    parameter type rsp_t = bfs_pkg::cmac_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // authenticator requests, served first
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,

    // puf controller requests
    input  logic puf_req_valid_i,
    output logic puf_req_ready_o,
    input  req_t puf_req_i,
    output logic puf_rsp_valid_o,
    output rsp_t puf_rsp_o,

    // held by the puf controller from its request until the response
    input logic [bfs_pkg::PUF_SECRET_WIDTH-1:0] secret_i,

    // engine through the arbiter
    output logic              aes_req_valid_o,
    input  logic              aes_req_ready_i,
    output bfs_pkg::aes_req_t aes_req_o,
    input  logic              aes_rsp_valid_i,
    input  bfs_pkg::aes_rsp_t aes_rsp_i
);

  localparam int unsigned BLOCK_WIDTH = bfs_pkg::BLOCK_WIDTH;
  localparam int unsigned SECRET_WIDTH = bfs_pkg::PUF_SECRET_WIDTH;
  localparam logic [7:0] PAD_BYTE = 8'h80;
  localparam logic [7:0] SUBKEY_POLY = 8'h87;
  localparam logic [BLOCK_WIDTH-1:0] DEVICE_KEY_HEADER = {
    bfs_pkg::PUF_DOMAIN_BYTE, bfs_pkg::PUF_LABEL
  };
  // an idle engine gives the tag after 65 cycles, and client 1 can take the
  // engine twice just before this unit needs it, for 19 cycles each time
  localparam int unsigned RESPONSE_LIMIT = 103;
  // the device key waits for the engine at the subkey, the middle and the last block
  localparam int unsigned DEVICE_KEY_LIMIT = 145;

  typedef logic [BLOCK_WIDTH-1:0] block_t;

  // blocks sent to the engine, in this order
  typedef enum logic [2:0] {
    ISSUE_SUBKEY = 3'd0,
    ISSUE_FIRST  = 3'd1,
    ISSUE_MIDDLE = 3'd2,
    ISSUE_LAST   = 3'd3,
    ISSUE_NONE   = 3'd4
  } issue_e;

  // engine results, in the same order
  typedef enum logic [2:0] {
    EXPECT_SUBKEY = 3'd0,
    EXPECT_FIRST  = 3'd1,
    EXPECT_MIDDLE = 3'd2,
    EXPECT_TAG    = 3'd3,
    EXPECT_NONE   = 3'd4
  } expect_e;

  function automatic block_t gf_double(block_t value);
    return {value[BLOCK_WIDTH-2:0], 1'b0} ^ {{(BLOCK_WIDTH - 8) {1'b0}}, value[BLOCK_WIDTH-1] ? SUBKEY_POLY : 8'h00};
  endfunction

  // A port can only ask for its own two messages, so a tag under the puf key never
  // reaches the authenticator and the puf controller never gets one under the test key.
  function automatic bfs_pkg::cmac_msg_e auth_message(bfs_pkg::cmac_msg_e msg);
    return msg == bfs_pkg::CMAC_MSG_SESSION ? bfs_pkg::CMAC_MSG_SESSION : bfs_pkg::CMAC_MSG_RESPONSE;
  endfunction

  function automatic bfs_pkg::cmac_msg_e puf_message(bfs_pkg::cmac_msg_e msg);
    return msg == bfs_pkg::CMAC_MSG_KEY_CHECK ? bfs_pkg::CMAC_MSG_KEY_CHECK : bfs_pkg::CMAC_MSG_DEVICE_KEY;
  endfunction

  function automatic logic from_puf(bfs_pkg::cmac_msg_e msg);
    return msg inside {bfs_pkg::CMAC_MSG_DEVICE_KEY, bfs_pkg::CMAC_MSG_KEY_CHECK};
  endfunction

  // first engine input after the subkey
  function automatic block_t first_block(bfs_pkg::cmac_msg_e msg, block_t nonce);
    case (msg)
      bfs_pkg::CMAC_MSG_DEVICE_KEY: return DEVICE_KEY_HEADER;
      bfs_pkg::CMAC_MSG_KEY_CHECK: return '0;
      default: return nonce;
    endcase
  endfunction

  // last block of the message with its 10* padding, the level as one byte
  function automatic block_t last_block(bfs_pkg::cmac_msg_e msg,
                                        logic [bfs_pkg::DEVICE_ID_WIDTH-1:0] device_id,
                                        bfs_pkg::level_e level, block_t secret_low);
    logic [7:0] level_byte;
    level_byte = 8'(level);
    case (msg)
      bfs_pkg::CMAC_MSG_RESPONSE: return {device_id, level_byte, PAD_BYTE, 48'h0};
      bfs_pkg::CMAC_MSG_SESSION: return {level_byte, PAD_BYTE, 112'h0};
      bfs_pkg::CMAC_MSG_DEVICE_KEY: return secret_low;
      default: return '0;
    endcase
  endfunction

  logic ready_q;
  logic busy_q;
  issue_e issue_q;
  expect_e expect_q;
  logic rsp_valid_q;
  bfs_pkg::cmac_msg_e msg_q;

  block_t nonce_q;
  block_t chain_q;

  logic auth_accept;
  logic puf_accept;
  logic accept;
  req_t accepted;
  bfs_pkg::cmac_msg_e accepted_msg;
  logic three_blocks;
  logic puf_owner;
  logic issue_taken;
  logic tag_done;
  block_t subkey_one;
  block_t subkey_two;

  // fixed priority, the authenticator first
  assign auth_accept = req_valid_i && ready_q;
  assign puf_accept = puf_req_valid_i && ready_q && !req_valid_i;
  assign accept = auth_accept || puf_accept;
  assign accepted = auth_accept ? req_i : puf_req_i;
  assign accepted_msg = auth_accept ? auth_message(accepted.msg) : puf_message(accepted.msg);

  assign three_blocks = msg_q == bfs_pkg::CMAC_MSG_DEVICE_KEY;
  assign puf_owner = from_puf(msg_q);
  assign issue_taken = aes_req_valid_o && aes_req_ready_i;
  assign tag_done = aes_rsp_valid_i && expect_q == EXPECT_TAG;

  // engine requests
  always_comb begin
    aes_req_valid_o = 1'b0;
    case (msg_q)
      bfs_pkg::CMAC_MSG_RESPONSE: aes_req_o.key_select = bfs_pkg::KEY_TEST;
      bfs_pkg::CMAC_MSG_SESSION: aes_req_o.key_select = bfs_pkg::KEY_SCAN;
      default: aes_req_o.key_select = bfs_pkg::KEY_PUF;
    endcase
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
        ISSUE_MIDDLE: begin
          aes_req_valid_o = expect_q == EXPECT_MIDDLE;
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

      // the key check is one block, sent as the last one
      if (accept) begin
        ready_q <= 1'b0;
        busy_q  <= 1'b1;
        msg_q   <= accepted_msg;
        if (accepted_msg == bfs_pkg::CMAC_MSG_KEY_CHECK) begin
          issue_q  <= ISSUE_LAST;
          expect_q <= EXPECT_TAG;
        end else begin
          issue_q  <= ISSUE_SUBKEY;
          expect_q <= EXPECT_SUBKEY;
        end
      end else if (!busy_q) begin
        ready_q <= 1'b1;
      end

      if (issue_taken) begin
        case (issue_q)
          ISSUE_SUBKEY: issue_q <= ISSUE_FIRST;
          ISSUE_FIRST: issue_q <= three_blocks ? ISSUE_MIDDLE : ISSUE_LAST;
          ISSUE_MIDDLE: issue_q <= ISSUE_LAST;
          ISSUE_LAST: issue_q <= ISSUE_NONE;
          ISSUE_NONE: issue_q <= ISSUE_NONE;
          default: issue_q <= ISSUE_NONE;
        endcase
      end

      if (aes_rsp_valid_i) begin
        case (expect_q)
          EXPECT_SUBKEY: expect_q <= EXPECT_FIRST;
          EXPECT_FIRST: expect_q <= three_blocks ? EXPECT_MIDDLE : EXPECT_TAG;
          EXPECT_MIDDLE: expect_q <= EXPECT_TAG;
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

  // subkeys K1 and K2 from L
  assign subkey_one = gf_double(aes_rsp_i.block);
  assign subkey_two = gf_double(subkey_one);

  // The chain starts as the padded last block, and the subkey and the cipher block before
  // the last are folded into it as they return, so the last engine input is ready once both
  // are in. The nonce register carries the first block, then the middle one, and is cleared
  // when the result of the block it held returns. The tag is cleared after its response cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonce_q <= '0;
      chain_q <= '0;
    end else if (accept) begin
      nonce_q <= first_block(accepted_msg, accepted.nonce);
      chain_q <= last_block(
          accepted_msg, accepted.device_id, accepted.level, secret_i[BLOCK_WIDTH-1:0]
      );
    end else if (aes_rsp_valid_i) begin
      case (expect_q)
        EXPECT_SUBKEY: chain_q <= chain_q ^ (three_blocks ? subkey_one : subkey_two);
        EXPECT_FIRST: begin
          if (three_blocks) begin
            nonce_q <= aes_rsp_i.block ^ secret_i[SECRET_WIDTH-1:BLOCK_WIDTH];
          end else begin
            nonce_q <= '0;
            chain_q <= chain_q ^ aes_rsp_i.block;
          end
        end
        EXPECT_MIDDLE: begin
          nonce_q <= '0;
          chain_q <= chain_q ^ aes_rsp_i.block;
        end
        EXPECT_TAG: chain_q <= aes_rsp_i.block;
        EXPECT_NONE: ;
        default: ;
      endcase
    end else if (rsp_valid_q) begin
      chain_q <= '0;
    end
  end

  // responses
  assign req_ready_o = ready_q;
  assign puf_req_ready_o = ready_q && !req_valid_i;
  assign rsp_valid_o = rsp_valid_q && !puf_owner;
  assign puf_rsp_valid_o = rsp_valid_q && puf_owner;

  always_comb begin
    rsp_o = '0;
    rsp_o.msg = msg_q;
    rsp_o.tag = rsp_valid_o ? chain_q : '0;
    puf_rsp_o = '0;
    puf_rsp_o.msg = msg_q;
    puf_rsp_o.tag = puf_rsp_valid_o ? chain_q : '0;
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

  puf_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    puf_req_valid_i && !puf_req_ready_o |=> puf_req_valid_i && $stable(
      puf_req_i
  ))
  else $error("cmac puf request changed before it was accepted");

  auth_messages_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |-> req_i.msg inside {bfs_pkg::CMAC_MSG_RESPONSE, bfs_pkg::CMAC_MSG_SESSION})
  else $error("cmac authenticator asked for a puf message");

  puf_messages_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    puf_req_valid_i |-> puf_req_i.msg inside {bfs_pkg::CMAC_MSG_DEVICE_KEY, bfs_pkg::CMAC_MSG_KEY_CHECK})
  else $error("cmac puf controller asked for an authentication message");

  secret_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy_q || rsp_valid_q) && msg_q == bfs_pkg::CMAC_MSG_DEVICE_KEY |-> $stable(
      secret_i
  ))
  else $error("cmac secret changed during the device key");

  engine_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_req_valid_o && !aes_req_ready_i |=> aes_req_valid_o && $stable(
      aes_req_o
  ))
  else $error("cmac engine request changed before it was accepted");

  ready_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready_o || puf_req_ready_o |-> !busy_q)
  else $error("cmac ready while busy");

  auth_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_i |-> !puf_req_ready_o)
  else $error("cmac puf request taken over the authenticator's");

  // each result follows its own request
  subkey_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_rsp_valid_i && expect_q == EXPECT_SUBKEY |-> busy_q && issue_q != ISSUE_SUBKEY)
  else $error("cmac subkey result before its request");

  first_block_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_rsp_valid_i && expect_q == EXPECT_FIRST |->
      busy_q && issue_q inside {ISSUE_MIDDLE, ISSUE_LAST, ISSUE_NONE})
  else $error("cmac first block result before its request");

  middle_block_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_rsp_valid_i && expect_q == EXPECT_MIDDLE |-> busy_q && issue_q == ISSUE_LAST && three_blocks)
  else $error("cmac middle block result before its request");

  tag_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_rsp_valid_i && expect_q == EXPECT_TAG |-> busy_q && issue_q == ISSUE_NONE)
  else $error("cmac tag before the last block was sent");

  tag_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) auth_accept |-> ##[1:RESPONSE_LIMIT] rsp_valid_o)
  else $error("cmac tag later than 103 cycles after the request");

  puf_tag_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    puf_accept |-> ##[1:DEVICE_KEY_LIMIT] puf_rsp_valid_o)
  else $error("cmac puf tag later than 145 cycles after the request");

  tag_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_q |-> ready_q && !busy_q)
  else $error("cmac tag while a message is in progress");

  // reference of the request each port has outstanding
  logic auth_outstanding_q;
  logic puf_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auth_outstanding_q <= 1'b0;
      puf_outstanding_q  <= 1'b0;
    end else begin
      auth_outstanding_q <= auth_accept || auth_outstanding_q && !rsp_valid_o;
      puf_outstanding_q  <= puf_accept || puf_outstanding_q && !puf_rsp_valid_o;
    end
  end

  auth_response_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o |-> auth_outstanding_q)
  else $error("cmac tag to the authenticator, which has no request outstanding");

  puf_response_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n) puf_rsp_valid_o |-> puf_outstanding_q)
  else $error("cmac tag to the puf controller, which has no request outstanding");

  one_outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(auth_outstanding_q && puf_outstanding_q))
  else $error("cmac requests of both ports outstanding");

  // intermediates
  state_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rsp_valid_q
  ) && !$past(
      accept
  ) |-> chain_q == '0 && nonce_q == '0)
  else $error("cmac subkey or tag left after the response");

  idle_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q && !rsp_valid_q |-> chain_q == '0 && nonce_q == '0)
  else $error("cmac intermediate held while idle");

  nonce_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) expect_q == EXPECT_TAG |-> nonce_q == '0)
  else $error("cmac message block held after the block before the last");

  // none of this unit's blocks is in the engine before the subkey, the middle or the last
  // block, so a refused request then waits for the other client
  cp_request_waits_for_engine :
  cover property (@(posedge clk) disable iff (!rst_n)
      aes_req_valid_o && !aes_req_ready_i && issue_q inside {ISSUE_SUBKEY, ISSUE_MIDDLE, ISSUE_LAST});

  cp_both_ports_request :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid_i && puf_req_valid_i && ready_q);

  cp_puf_waits_for_message :
  cover property (@(posedge clk) disable iff (!rst_n) puf_req_valid_i && busy_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
