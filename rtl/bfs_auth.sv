module bfs_auth #(
    parameter bfs_pkg::cfg_t CFG               = bfs_pkg::CFG_DEFAULT,
    parameter type           req_t             = bfs_pkg::auth_req_t,
    parameter type           cmac_rsp_t        = bfs_pkg::cmac_rsp_t,
    parameter type           otp_rsp_t         = bfs_pkg::otp_rsp_t,
    parameter type           keystore_status_t = bfs_pkg::keystore_status_t
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      req_valid_i,
    output logic                                                      req_ready_o,
    input  req_t                                                      req_i,
    output logic                                                      rsp_valid_o,
    output bfs_pkg::auth_rsp_t                                        rsp_o,
    output bfs_pkg::auth_status_t                                     status_o,
    input  logic                                                      entropy_valid_i,
    output logic                                                      entropy_ready_o,
    input  logic                  [       bfs_pkg::ENTROPY_WIDTH-1:0] entropy_data_i,
    output logic                                                      cmac_req_valid_o,
    input  logic                                                      cmac_req_ready_i,
    output bfs_pkg::cmac_req_t                                        cmac_req_o,
    input  logic                                                      cmac_rsp_valid_i,
    input  cmac_rsp_t                                                 cmac_rsp_i,
    output logic                                                      otp_req_valid_o,
    input  logic                                                      otp_req_ready_i,
    output bfs_pkg::otp_req_t                                         otp_req_o,
    input  logic                                                      otp_rsp_valid_i,
    input  otp_rsp_t                                                  otp_rsp_i,
    // the control hub gates levels by the lifecycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  keystore_status_t                                          keystore_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [  $clog2(CFG.ATTEMPT_SLOTS+1)-1:0] log_next_slot_i,
    input  logic                  [bfs_pkg::LIFETIME_FAILS_WIDTH-1:0] log_lifetime_fails_i,
    input  logic                                                      log_full_i,
    input  logic                                                      lock_permanent_i,
    input  logic                                                      grant_i,
    input  logic                                                      kill_i,
    output logic                  [           bfs_pkg::KEY_WIDTH-1:0] session_key_o,
    output logic                                                      session_key_valid_o
);

  import bfs_pkg::*;

  localparam int unsigned DRAW_WORDS = 2;
  localparam int unsigned DRAW_WIDTH = DRAW_WORDS * ENTROPY_WIDTH;
  localparam int unsigned WORD_INDEX_WIDTH = unsigned'($clog2(DRAW_WORDS));
  localparam int unsigned NONCE_SLOT_WIDTH = 8;
  localparam int unsigned NUMBER_WIDTH = NONCE_WIDTH - DRAW_WIDTH - NONCE_SLOT_WIDTH;
  localparam int unsigned COMPARE_CYCLES = 8;
  localparam int unsigned COMPARE_CHUNK = TAG_WIDTH / COMPARE_CYCLES;
  localparam int unsigned COMPARE_INDEX_WIDTH = unsigned'($clog2(COMPARE_CYCLES));
  localparam int unsigned SLOT_WIDTH = unsigned'($clog2(CFG.ATTEMPT_SLOTS + 1));
  localparam int unsigned SLOTS_PER_WORD = OTP_DATA_WIDTH / 2;
  localparam int unsigned SLOT_BIT_WIDTH = unsigned'($clog2(SLOTS_PER_WORD));
  localparam int unsigned OWED_WIDTH = 3;
  localparam int unsigned OTP_PENDING_WIDTH = unsigned'($clog2(OTP_MAX_OUTSTANDING + 1));
  localparam logic [OTP_DATA_WIDTH-1:0] ATTEMPT_BIT = 32'h0000_0001;
  localparam logic [OTP_DATA_WIDTH-1:0] PASS_BIT = 32'h0000_0002;
  localparam logic [OTP_DATA_WIDTH-1:0] ADVANCE_RETURNED = 32'h0000_0004;
  localparam logic [OTP_DATA_WIDTH-1:0] LOCK_PATTERN = 32'hFFFF_FFFF;

  typedef enum logic [4:0] {
    AUTH_IDLE,
    AUTH_DRAW,
    AUTH_ISSUE,
    AUTH_CMAC_RESPONSE,
    AUTH_CMAC_SESSION,
    AUTH_ATTEMPT_PROGRAM,
    AUTH_ATTEMPT_READ,
    AUTH_ATTEMPT_WAIT,
    AUTH_CMAC_WAIT,
    AUTH_COMPARE,
    AUTH_VERDICT,
    AUTH_PASS_PROGRAM,
    AUTH_PASS_WAIT,
    AUTH_ADVANCE_PROGRAM,
    AUTH_ADVANCE_WAIT,
    AUTH_LOCK_PROGRAM,
    AUTH_LOCK_WAIT
  } state_e;

  state_e                              state_q;
  logic                                accept;
  logic                                draw_cancel;
  logic                                locked;
  logic                                lifetime_spent;
  logic                                store_fault;
  logic                                lock_missing;

  // nonce
  logic                                entropy_take;
  logic      [   WORD_INDEX_WIDTH-1:0] draw_index;
  logic                                draw_last;
  // a nonce draw goes on after a failed repetition test, which only the alarm reports
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                entropy_failed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                entropy_alarm;
  logic      [         DRAW_WIDTH-1:0] draw_q;
  logic      [       NUMBER_WIDTH-1:0] number_next_q;
  logic      [        NONCE_WIDTH-1:0] nonce_q;
  logic                                nonce_valid_q;
  logic                                nonce_pending_q;
  level_e                              nonce_level_q;

  // cmac results
  logic      [         OWED_WIDTH-1:0] owed_q;
  logic      [         OWED_WIDTH-1:0] discard_q;
  logic      [          TAG_WIDTH-1:0] expected_q;
  logic                                expected_ready_q;
  logic      [          KEY_WIDTH-1:0] session_key_q;
  logic                                session_ready_q;
  logic                                session_key_valid_q;
  logic                                cmac_issue;
  logic                                cmac_owed;
  logic                                kill;
  logic                                drop;

  // attempt
  // the top bit only marks a full log, which is refused before a slot is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [         SLOT_WIDTH-1:0] slot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [          TAG_WIDTH-1:0] response_q;
  logic      [      COMPARE_CHUNK-1:0] difference_q;
  logic      [COMPARE_INDEX_WIDTH-1:0] compare_index_q;
  logic                                compare_armed_q;
  logic      [      COMPARE_CHUNK-1:0] expected_chunk;
  logic                                pass_q;
  logic      [  OTP_PENDING_WIDTH-1:0] otp_pending_q;
  logic                                otp_fault_seen_q;
  logic                                otp_fault_q;
  logic      [  POWER_FAILS_WIDTH-1:0] power_fails_q;
  logic                                lock_power_q;
  logic                                otp_issue;
  logic                                otp_last_response;
  logic                                otp_response_fault;
  logic      [     OTP_ADDR_WIDTH-1:0] slot_addr;
  logic      [     OTP_DATA_WIDTH-1:0] attempt_bit;
  logic      [     OTP_DATA_WIDTH-1:0] pass_bit;
  auth_rsp_t                           final_rsp_q;
  logic                                compare_pass;
  logic                                attempt_fault;

  // response port
  logic                                rsp_valid_q;
  auth_rsp_t                           rsp_q;
  logic                                respond;
  auth_rsp_t                           respond_data;

  // a kill also ends a draw, so no nonce is issued for a request that was
  // overtaken by a TAP reset, a new challenge or a lifecycle change
  assign req_ready_o = (state_q == AUTH_IDLE) ||
      (state_q == AUTH_DRAW && req_i.op == AUTH_OP_KILL_NONCE);
  assign accept = req_valid_i && req_ready_o;

  // A kill that waits behind a held RESPONSE ends the draw through kill_i. The
  // KILL request that follows it then kills nothing.
  assign draw_cancel = (state_q == AUTH_DRAW) && (accept || kill_i);
  assign lifetime_spent = log_lifetime_fails_i >= bfs_pkg::LIFETIME_FAILS_WIDTH'(CFG.LIFETIME_FAIL_LIMIT);
  assign store_fault = !keystore_status_i.done || keystore_status_i.error || otp_fault_q;
  assign locked = lock_power_q || lock_permanent_i || store_fault || lifetime_spent;
  assign lock_missing = lifetime_spent && !lock_permanent_i && !store_fault;

  // entropy words, repetition test across nonces
  bfs_entropy_draw #(
      .WORDS   (DRAW_WORDS),
      .PER_DRAW(1'b0)
  ) u_entropy (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_i      (state_q == AUTH_DRAW && !draw_cancel),
      .draw_i         (state_q == AUTH_DRAW),
      .cancel_i       (1'b0),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_data_i (entropy_data_i),
      .take_o         (entropy_take),
      .index_o        (draw_index),
      .last_o         (draw_last),
      .failed_o       (entropy_failed),
      .alarm_o        (entropy_alarm)
  );

  // draw register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draw_q <= '0;
    end else if (entropy_take) begin
      // words are written by slot on every take, so the wide enables do not wait for the repeat
      // compare, and a repeated word is overwritten by the next kept word in the same slot
      for (int unsigned word = 0; word < DRAW_WORDS; word++) begin
        if (draw_index == WORD_INDEX_WIDTH'(word)) begin
          draw_q[DRAW_WIDTH-1-ENTROPY_WIDTH*word-:ENTROPY_WIDTH] <= entropy_data_i;
        end
      end
    end
  end

  // number of the next nonce, kept ready so that an issue only copies it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_next_q <= NUMBER_WIDTH'(1);
    end else if (state_q == AUTH_ISSUE) begin
      number_next_q <= number_next_q + 1'b1;
    end
  end

  // otp requests
  assign slot_addr = OTP_ATTEMPT_LOG_BASE | OTP_ADDR_WIDTH'(slot_q[SLOT_WIDTH-2:SLOT_BIT_WIDTH]);
  assign attempt_bit = ATTEMPT_BIT << {slot_q[SLOT_BIT_WIDTH-1:0], 1'b0};
  assign pass_bit = PASS_BIT << {slot_q[SLOT_BIT_WIDTH-1:0], 1'b0};

  always_comb begin
    otp_req_valid_o = 1'b0;
    otp_req_o.write = 1'b1;
    otp_req_o.addr  = slot_addr;
    otp_req_o.wdata = '0;
    if (state_q == AUTH_ATTEMPT_PROGRAM) begin
      otp_req_valid_o = 1'b1;
      otp_req_o.wdata = attempt_bit;
    end else if (state_q == AUTH_ATTEMPT_READ) begin
      otp_req_valid_o = 1'b1;
      otp_req_o.write = 1'b0;
    end else if (state_q == AUTH_PASS_PROGRAM) begin
      otp_req_valid_o = 1'b1;
      otp_req_o.wdata = pass_bit;
    end else if (state_q == AUTH_ADVANCE_PROGRAM) begin
      otp_req_valid_o = 1'b1;
      otp_req_o.addr  = OTP_LC_ADVANCE;
      otp_req_o.wdata = ADVANCE_RETURNED;
    end else if (state_q == AUTH_LOCK_PROGRAM) begin
      otp_req_valid_o = 1'b1;
      otp_req_o.addr  = OTP_PERMANENT_LOCK;
      otp_req_o.wdata = LOCK_PATTERN;
    end else begin
      otp_req_o.write = 1'b0;
      otp_req_o.addr  = '0;
    end
  end

  assign otp_issue = otp_req_valid_o && otp_req_ready_i;
  assign otp_last_response = otp_rsp_valid_i && (otp_pending_q == OTP_PENDING_WIDTH'(1'b1));
  assign otp_response_fault = otp_fault_seen_q || otp_rsp_i.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_pending_q    <= '0;
      otp_fault_seen_q <= 1'b0;
    end else begin
      if (otp_issue && !otp_rsp_valid_i) begin
        otp_pending_q <= otp_pending_q + 1'b1;
      end else if (!otp_issue && otp_rsp_valid_i) begin
        otp_pending_q <= otp_pending_q - 1'b1;
      end
      if (otp_last_response) begin
        otp_fault_seen_q <= 1'b0;
      end else if (otp_rsp_valid_i && otp_rsp_i.error) begin
        otp_fault_seen_q <= 1'b1;
      end
    end
  end

  // cmac requests, expected response first
  assign cmac_req_valid_o = (state_q == AUTH_CMAC_RESPONSE) || (state_q == AUTH_CMAC_SESSION);
  assign cmac_req_o.msg = (state_q == AUTH_CMAC_SESSION) ? CMAC_MSG_SESSION : CMAC_MSG_RESPONSE;
  assign cmac_req_o.nonce = nonce_q;
  assign cmac_req_o.device_id = keystore_status_i.device_id;
  assign cmac_req_o.level = nonce_level_q;
  assign cmac_issue = cmac_req_valid_o && cmac_req_ready_i;

  // a response consumes the nonce at once, its cmac results live until the verdict
  assign kill = (accept && (req_i.op == AUTH_OP_CHALLENGE || req_i.op == AUTH_OP_KILL_NONCE
                            || req_i.op == AUTH_OP_RESPONSE))
              || (state_q == AUTH_VERDICT);
  assign drop = (accept && (req_i.op == AUTH_OP_CHALLENGE || req_i.op == AUTH_OP_KILL_NONCE))
              || (state_q == AUTH_VERDICT && !compare_pass);

  // grant end, seen as the fall of the control hub's grant
  logic grant_q;
  logic grant_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_i;
    end
  end

  assign grant_end = grant_q && !grant_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q           <= '0;
      discard_q        <= '0;
      expected_q       <= '0;
      expected_ready_q <= 1'b0;
      session_key_q    <= '0;
      session_ready_q  <= 1'b0;
    end else begin
      logic [OWED_WIDTH-1:0] owed;
      logic [OWED_WIDTH-1:0] discard;
      owed    = owed_q + OWED_WIDTH'(cmac_issue);
      discard = discard_q;
      if (cmac_rsp_valid_i) begin
        owed = owed - 1'b1;
        if (discard != '0) begin
          discard = discard - 1'b1;
        end else if (cmac_rsp_i.msg == CMAC_MSG_RESPONSE) begin
          expected_q       <= cmac_rsp_i.tag;
          expected_ready_q <= 1'b1;
        end else begin
          session_key_q   <= cmac_rsp_i.tag;
          session_ready_q <= 1'b1;
        end
      end
      // owed results of a dropped nonce are discarded on arrival
      if (drop) begin
        discard = owed;
        expected_ready_q <= 1'b0;
        session_ready_q  <= 1'b0;
      end else if (state_q == AUTH_VERDICT) begin
        expected_ready_q <= 1'b0;
      end

      // no tag outlives its use: the expected response goes after the
      // verdict, the session key with its nonce or when the grant ends
      if (drop || state_q == AUTH_VERDICT) expected_q <= '0;
      if (drop || grant_end) session_key_q <= '0;
      owed_q    <= owed;
      discard_q <= discard;
    end
  end

  // nonce state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonce_q         <= '0;
      nonce_valid_q   <= 1'b0;
      nonce_pending_q <= 1'b0;
      nonce_level_q   <= LEVEL_NONE;
    end else begin
      if (kill) begin
        nonce_valid_q <= 1'b0;
      end
      if (accept && req_i.op == AUTH_OP_CHALLENGE && !locked && !log_full_i) begin
        nonce_pending_q <= 1'b1;
        nonce_level_q   <= req_i.level;
      end
      if (draw_cancel) begin
        nonce_pending_q <= 1'b0;
      end
      if (state_q == AUTH_ISSUE) begin
        nonce_q         <= {draw_q, NONCE_SLOT_WIDTH'(log_next_slot_i), number_next_q};
        nonce_valid_q   <= 1'b1;
        nonce_pending_q <= 1'b0;
      end
    end
  end

  // fixed-length compare, 16 bits a cycle
  always_comb begin
    expected_chunk = '0;
    for (int unsigned chunk = 0; chunk < COMPARE_CYCLES; chunk++) begin
      if (compare_index_q == COMPARE_INDEX_WIDTH'(chunk)) begin
        expected_chunk = expected_q[COMPARE_CHUNK*chunk+:COMPARE_CHUNK];
      end
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q      <= '0;
      difference_q    <= '0;
      compare_index_q <= '0;
      compare_armed_q <= 1'b0;
      pass_q          <= 1'b0;
      slot_q          <= '0;
    end else begin
      if (accept && req_i.op == AUTH_OP_RESPONSE) begin
        response_q      <= req_i.response;
        slot_q          <= log_next_slot_i;
        compare_armed_q <= nonce_valid_q;
        pass_q          <= 1'b0;
      end
      if (state_q == AUTH_ATTEMPT_WAIT) begin
        difference_q    <= '0;
        compare_index_q <= '0;
      end
      if (state_q == AUTH_COMPARE) begin
        difference_q <= difference_q | (response_q[COMPARE_CHUNK-1:0] ^ expected_chunk);
        response_q <= response_q >> COMPARE_CHUNK;
        compare_index_q <= compare_index_q + 1'b1;
      end

      if (state_q == AUTH_VERDICT) begin
        pass_q <= compare_pass;
      end
    end
  end

  // failure counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_fails_q <= '0;
      lock_power_q  <= 1'b0;
    end else if (state_q == AUTH_VERDICT && !compare_pass) begin
      if (power_fails_q != '1) begin
        power_fails_q <= power_fails_q + 1'b1;
      end
      if (power_fails_q + 1'b1 >= POWER_FAILS_WIDTH'(CFG.POWER_FAIL_LIMIT)) begin
        lock_power_q <= 1'b1;
      end
    end
  end

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= AUTH_IDLE;
      otp_fault_q <= 1'b0;
      final_rsp_q <= '0;
    end else begin
      case (state_q)
        AUTH_IDLE: begin
          if (accept) begin
            case (req_i.op)
              AUTH_OP_CHALLENGE: begin
                if (!locked && !log_full_i) begin
                  state_q <= AUTH_DRAW;
                end else if (lock_missing) begin
                  // a cut after the last failure can leave the lock word unprogrammed
                  final_rsp_q <= '{
                      result: AUTH_RESULT_REFUSED,
                      level: req_i.level,
                      refusal: REFUSE_LOCKED
                  };
                  state_q <= AUTH_LOCK_PROGRAM;
                end
              end
              AUTH_OP_RESPONSE: begin
                if (!locked && !log_full_i) begin
                  state_q <= AUTH_ATTEMPT_PROGRAM;
                end
              end
              AUTH_OP_KILL_NONCE: state_q <= AUTH_IDLE;
              AUTH_OP_ADVANCE: state_q <= AUTH_IDLE;
              default: state_q <= AUTH_IDLE;
            endcase
          end
        end
        AUTH_DRAW: begin
          if (draw_cancel) begin
            state_q <= AUTH_IDLE;
          end else if (draw_last) begin
            state_q <= AUTH_ISSUE;
          end
        end
        AUTH_ISSUE: begin
          state_q <= AUTH_CMAC_RESPONSE;
        end
        AUTH_CMAC_RESPONSE: begin
          if (cmac_req_ready_i) begin
            state_q <= AUTH_CMAC_SESSION;
          end
        end
        AUTH_CMAC_SESSION: begin
          if (cmac_req_ready_i) begin
            state_q <= AUTH_IDLE;
          end
        end
        AUTH_ATTEMPT_PROGRAM: begin
          if (otp_req_ready_i) begin
            state_q <= AUTH_ATTEMPT_READ;
          end
        end
        AUTH_ATTEMPT_READ: begin
          if (otp_req_ready_i) begin
            state_q <= AUTH_ATTEMPT_WAIT;
          end
        end
        AUTH_ATTEMPT_WAIT: begin
          if (otp_last_response) begin
            if (attempt_fault) begin
              otp_fault_q <= 1'b1;
              state_q     <= AUTH_IDLE;
            end else if (cmac_owed) begin
              state_q <= AUTH_CMAC_WAIT;
            end else begin
              state_q <= AUTH_COMPARE;
            end
          end
        end
        AUTH_CMAC_WAIT: begin
          if (!cmac_owed) begin
            state_q <= AUTH_COMPARE;
          end
        end
        AUTH_COMPARE: begin
          if (compare_index_q == COMPARE_INDEX_WIDTH'(COMPARE_CYCLES - 1)) begin
            state_q <= AUTH_VERDICT;
          end
        end
        AUTH_VERDICT: begin
          if (compare_pass) begin
            state_q <= AUTH_PASS_PROGRAM;
          end else if (lock_missing) begin
            final_rsp_q <= '{
                result: AUTH_RESULT_FAIL,
                level: nonce_level_q,
                refusal: REFUSE_NONE
            };
            state_q <= AUTH_LOCK_PROGRAM;
          end else begin
            state_q <= AUTH_IDLE;
          end
        end
        AUTH_PASS_PROGRAM: begin
          if (otp_req_ready_i) begin
            state_q <= AUTH_PASS_WAIT;
          end
        end
        AUTH_PASS_WAIT: begin
          if (otp_last_response) begin
            if (otp_response_fault) begin
              otp_fault_q <= 1'b1;
              state_q     <= AUTH_IDLE;
            end else if (nonce_level_q == LEVEL_ADVANCE) begin
              state_q <= AUTH_ADVANCE_PROGRAM;
            end else begin
              state_q <= AUTH_IDLE;
            end
          end
        end
        AUTH_ADVANCE_PROGRAM: begin
          if (otp_req_ready_i) begin
            state_q <= AUTH_ADVANCE_WAIT;
          end
        end
        AUTH_ADVANCE_WAIT: begin
          if (otp_last_response) begin
            if (otp_response_fault) begin
              otp_fault_q <= 1'b1;
            end
            state_q <= AUTH_IDLE;
          end
        end
        AUTH_LOCK_PROGRAM: begin
          if (otp_req_ready_i) begin
            state_q <= AUTH_LOCK_WAIT;
          end
        end
        AUTH_LOCK_WAIT: begin
          if (otp_last_response) begin
            if (otp_response_fault) begin
              otp_fault_q <= 1'b1;
            end
            state_q <= AUTH_IDLE;
          end
        end
        // state_q is reset to a listed state and only loaded with listed states
        // verilator coverage_off
        default: state_q <= AUTH_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  // responses
  assign cmac_owed = compare_armed_q && !(expected_ready_q && session_ready_q);
  assign compare_pass = compare_armed_q && (difference_q == '0);
  assign attempt_fault = otp_response_fault || !(|(otp_rsp_i.rdata & attempt_bit));

  always_comb begin
    respond      = 1'b0;
    respond_data = '{result: AUTH_RESULT_REFUSED, level: nonce_level_q, refusal: REFUSE_LOCKED};
    if (state_q == AUTH_IDLE) begin
      respond_data.level = req_i.level;
      respond_data.refusal = locked ? REFUSE_LOCKED : REFUSE_LOG_FULL;
      respond = accept && (locked || log_full_i)
              && (req_i.op == AUTH_OP_RESPONSE || (req_i.op == AUTH_OP_CHALLENGE && !lock_missing));
    end else if (state_q == AUTH_ATTEMPT_WAIT) begin
      respond = otp_last_response && attempt_fault;
    end else if (state_q == AUTH_VERDICT) begin
      respond_data = '{result: AUTH_RESULT_FAIL, level: nonce_level_q, refusal: REFUSE_NONE};
      respond = !compare_pass && !lock_missing;
    end else if (state_q == AUTH_PASS_WAIT) begin
      respond = otp_last_response && (otp_response_fault || nonce_level_q != LEVEL_ADVANCE);
      if (!otp_response_fault) begin
        respond_data = '{result: AUTH_RESULT_GRANT, level: nonce_level_q, refusal: REFUSE_NONE};
      end
    end else if (state_q == AUTH_ADVANCE_WAIT) begin
      respond = otp_last_response;
      if (!otp_response_fault) begin
        respond_data = '{
            result: AUTH_RESULT_ADVANCED,
            level: nonce_level_q,
            refusal: REFUSE_NONE
        };
      end
    end else if (state_q == AUTH_LOCK_WAIT) begin
      respond = otp_last_response;
      respond_data = final_rsp_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= respond;
      if (respond) begin
        rsp_q <= respond_data;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // session key, shown from the grant to the next request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_key_valid_q <= 1'b0;
    end else if (accept) begin
      session_key_valid_q <= 1'b0;
    end else if (respond && respond_data.result == AUTH_RESULT_GRANT) begin
      session_key_valid_q <= 1'b1;
    end
  end

  assign session_key_o = session_key_q;
  assign session_key_valid_o = session_key_valid_q;

  always_comb begin
    status_o.busy           = (state_q != AUTH_IDLE);
    status_o.nonce_pending  = nonce_pending_q;
    status_o.nonce_valid    = nonce_valid_q;
    status_o.nonce          = nonce_q;
    status_o.nonce_level    = nonce_level_q;
    status_o.nonce_serial   = nonce_q[SERIAL_WIDTH-1:0];
    status_o.lock_power     = lock_power_q;
    status_o.lock_permanent = lock_permanent_i;
    status_o.log_full       = log_full_i;
    status_o.entropy_alarm  = entropy_alarm;
    status_o.otp_error      = otp_fault_q;
    status_o.power_fails    = power_fails_q;
    status_o.lifetime_fails = log_lifetime_fails_i;
  end

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  logic nonce_passed_q;
  logic pass_programmed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonce_passed_q    <= 1'b0;
      pass_programmed_q <= 1'b0;
    end else begin
      if (state_q == AUTH_ISSUE) begin
        nonce_passed_q <= 1'b0;
      end else if (state_q == AUTH_VERDICT && compare_armed_q && difference_q == '0) begin
        nonce_passed_q <= 1'b1;
      end
      if (accept) begin
        pass_programmed_q <= 1'b0;
      end else if (state_q == AUTH_PASS_WAIT && otp_last_response && !otp_response_fault) begin
        pass_programmed_q <= 1'b1;
      end
    end
  end

  single_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == AUTH_VERDICT && compare_armed_q && difference_q == '0 |-> !nonce_passed_q)
  else $error("second pass on one nonce");

  grant_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && rsp_o.result == AUTH_RESULT_GRANT |-> pass_q && pass_programmed_q)
  else $error("grant without a pass and a programmed pass bit");

  compare_cycles_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q != AUTH_COMPARE ##1 state_q == AUTH_COMPARE
                   |-> state_q == AUTH_COMPARE [* COMPARE_CYCLES] ##1 state_q == AUTH_VERDICT)
  else $error("compare did not take exactly eight cycles");

  compare_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == AUTH_COMPARE && compare_armed_q |-> expected_ready_q && session_ready_q)
  else $error("compare started before the cmac results of its nonce");

  nonce_number_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == AUTH_ISSUE |=> nonce_q[NUMBER_WIDTH-1:0] == $past(
      nonce_q[NUMBER_WIDTH-1:0]
  ) + 1'b1)
  else $error("nonce number did not count up by one");

  session_key_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_end |=> session_key_q == '0)
  else $error("session key kept after the grant ended");

  expected_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == AUTH_VERDICT |=> expected_q == '0 || $past(
      cmac_rsp_valid_i
  ))
  else $error("expected response kept after its verdict");

  otp_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   otp_req_valid_o && !otp_req_ready_i |=> otp_req_valid_o && $stable(
      otp_req_o
  ))
  else $error("otp request changed before it was accepted");

  cmac_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmac_req_valid_o && !cmac_req_ready_i |=> cmac_req_valid_o && $stable(
      cmac_req_o
  ))
  else $error("cmac request changed before it was accepted");

  otp_outstanding_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   otp_pending_q <= OTP_PENDING_WIDTH'(OTP_MAX_OUTSTANDING))
  else $error("more than four otp requests outstanding");

  otp_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) otp_rsp_valid_i |-> otp_pending_q != '0)
  else $error("otp response without a request");

  initial begin
    assert (SLOT_WIDTH <= NONCE_SLOT_WIDTH)
    else $fatal(1, "the next attempt slot must fit its field of the nonce");
  end

  cmac_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmac_rsp_valid_i |-> owed_q != '0)
  else $error("cmac response without a request");

  inputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_valid_i, entropy_valid_i}));

  // a draw ended by a kill issues no nonce and takes no further word
  draw_cancel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   draw_cancel |=> state_q == AUTH_IDLE && !nonce_pending_q && !entropy_ready_o)
  else $error("nonce draw went on after a kill");

  cp_draw_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) draw_cancel);

  // the failure that takes the power-cycle lock, and the permanent lock programmed
  cp_power_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == AUTH_VERDICT && !compare_pass && !lock_power_q &&
      power_fails_q + 1'b1 >= POWER_FAILS_WIDTH'(CFG.POWER_FAIL_LIMIT));

  cp_permanent_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == AUTH_LOCK_WAIT && otp_last_response && !otp_response_fault);
`endif

endmodule
