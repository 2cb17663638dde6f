module bfs_repair_ctrl #(
    parameter bfs_pkg::cfg_t CFG       = bfs_pkg::CFG_DEFAULT,
    parameter type           entry_t   = bfs_pkg::repair_entry_t,
    parameter type           otp_rsp_t = bfs_pkg::otp_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic boot_valid_i,
    input entry_t [CFG.NUM_MEMS*CFG.SPARE_ROWS-1:0] boot_entries_i,
    input logic boot_none_i,
    output logic boot_done_o,
    input logic program_start_i,
    output logic program_done_o,
    input logic abort_i,
    input bfs_pkg::lifecycle_e lifecycle_i,
    input logic dirty_set_i,
    input bfs_pkg::slot_state_e [bfs_pkg::REPAIR_SLOTS-1:0] slot_state_i,
    output bfs_pkg::repair_status_t status_o,
    output logic chain_capture_o,
    output logic chain_shift_o,
    output logic chain_update_o,
    output logic chain_si_o,
    input logic chain_ret_i,
    output logic encode_start_o,
    output logic encode_valid_o,
    output logic [bfs_pkg::GF_WIDTH-1:0] encode_byte_o,
    input logic encode_done_i,
    input logic [2*CFG.RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] encode_parity_i,
    output logic otp_req_valid_o,
    input logic otp_req_ready_i,
    output bfs_pkg::otp_req_t otp_req_o,
    input logic otp_rsp_valid_i,
    input otp_rsp_t otp_rsp_i
);

  import bfs_pkg::*;

  localparam int unsigned ENTRIES = repair_entries(CFG);
  localparam int unsigned CHAIN_LENGTH = repair_chain_length(CFG);
  localparam int unsigned COLLAR_BITS = CFG.SPARE_ROWS * REPAIR_ENTRY_WIDTH;
  localparam int unsigned PARITY_BYTES = 2 * CFG.RS_T;
  localparam int unsigned RECORD_WORDS = record_words(CFG);
  localparam int unsigned PADDED_BYTES = 4 * RECORD_WORDS;
  localparam int unsigned RETURN_DELAY = 2 * CFG.MBIST_BUS_STAGES;
  localparam int unsigned COUNT_WIDTH = unsigned'($clog2(CHAIN_LENGTH + 1));
  localparam int unsigned BYTE_INDEX_WIDTH = unsigned'($clog2(RECORD_DATA_BYTES + 1));
  localparam int unsigned WORD_INDEX_WIDTH = unsigned'($clog2(REPAIR_SLOT_WORDS));
  localparam int unsigned SLOT_WIDTH = unsigned'($clog2(REPAIR_SLOTS));
  localparam int unsigned MAX_OUTSTANDING = 2;
  localparam int unsigned OUTSTANDING_WIDTH = unsigned'($clog2(MAX_OUTSTANDING + 1));
  localparam logic [WORD_INDEX_WIDTH-1:0] SEAL_INDEX = WORD_INDEX_WIDTH'(REPAIR_SLOT_WORDS - 1);
  localparam logic [OTP_DATA_WIDTH-1:0] SEAL_PATTERN = '1;

  typedef enum logic [3:0] {
    STATE_BOOT_WAIT     = 4'd0,
    STATE_BOOT_SHIFT    = 4'd1,
    STATE_BOOT_UPDATE   = 4'd2,
    STATE_BOOT_SETTLE   = 4'd3,
    STATE_IDLE          = 4'd4,
    STATE_READ          = 4'd5,
    STATE_ENCODE        = 4'd6,
    STATE_OFFER_PROGRAM = 4'd7,
    STATE_OFFER_READ    = 4'd8,
    STATE_WAIT          = 4'd9,
    STATE_DRAIN         = 4'd10
  } state_e;

  state_e                                                          state_q;
  state_e                                                          state_d;
  logic            [     CHAIN_LENGTH-1:0]                         image_q;
  logic            [     CHAIN_LENGTH-1:0]                         boot_image;
  entry_t          [          ENTRIES-1:0]                         boot_entries;
  entry_t                                                          lower;
  entry_t                                                          higher;
  logic            [      COUNT_WIDTH-1:0]                         issued_q;
  logic            [      COUNT_WIDTH-1:0]                         received_q;
  logic            [ BYTE_INDEX_WIDTH-1:0]                         byte_index_q;
  logic            [ WORD_INDEX_WIDTH-1:0]                         word_index_q;
  logic            [ WORD_INDEX_WIDTH-1:0]                         word_index_d;
  logic            [       SLOT_WIDTH-1:0]                         slot_q;
  logic            [       SLOT_WIDTH-1:0]                         blank_slot;
  logic                                                            blank_found;
  logic            [          ENTRIES-1:0][REPAIR_ENTRY_WIDTH-1:0] captured;
  logic            [RECORD_DATA_BYTES-1:0][          GF_WIDTH-1:0] data_bytes;
  logic            [     PADDED_BYTES-1:0][          GF_WIDTH-1:0] record;
  logic            [   OTP_DATA_WIDTH-1:0]                         record_word;
  logic            [   OTP_DATA_WIDTH-1:0]                         expected_q;
  logic            [  WORD_ONES_WIDTH-1:0]                         seal_ones;
  logic                                                            sample;
  logic                                                            begin_program;
  logic                                                            load_program;
  logic                                                            finish;
  program_status_e                                                 finish_status;
  program_status_e                                                 status_q;
  program_status_e                                                 fail_q;
  logic                                                            dirty_q;
  logic                                                            programming_q;
  logic                                                            done_q;
  logic                                                            boot_done_q;
  logic                                                            capture_q;
  logic                                                            shift_q;
  logic                                                            update_q;
  logic                                                            si_q;
  logic                                                            encode_start_q;
  logic                                                            encode_valid_q;
  logic            [         GF_WIDTH-1:0]                         encode_byte_q;
  logic                                                            req_valid_q;
  otp_req_t                                                        req_q;
  logic                                                            accept;
  logic            [OUTSTANDING_WIDTH-1:0]                         outstanding_q;
  logic                                                            read_response_q;
  logic                                                            held_q;
  logic                                                            held_abort_q;

  // chain position of each entry: collar 0 sits farthest from the return
  function automatic int unsigned entry_position(int unsigned entry);
    return (CFG.NUM_MEMS - 1 - entry / CFG.SPARE_ROWS) * COLLAR_BITS +
        (entry % CFG.SPARE_ROWS) * REPAIR_ENTRY_WIDTH;
  endfunction

  // a miscorrected record can hold two replacing entries of one memory on one row, which no
  // chain update may leave in a collar, so the higher spare loads without its valid bit
  always_comb begin
    boot_entries = boot_entries_i;
    lower        = '0;
    higher       = '0;
    for (int unsigned m = 0; m < CFG.NUM_MEMS; m++) begin
      for (int unsigned k = 1; k < CFG.SPARE_ROWS; k++) begin
        for (int unsigned j = 0; j < k; j++) begin
          lower  = boot_entries_i[m*CFG.SPARE_ROWS+j];
          higher = boot_entries_i[m*CFG.SPARE_ROWS+k];
          if (lower.valid && !lower.retired && higher.valid && !higher.retired &&
              lower.row == higher.row) begin
            boot_entries[m*CFG.SPARE_ROWS+k].valid = 1'b0;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    assign boot_image[entry_position(i)+:REPAIR_ENTRY_WIDTH] = boot_entries[i];
    assign captured[i] = image_q[entry_position(i)+:REPAIR_ENTRY_WIDTH];
  end

  // record bytes: entries high byte first, zero beyond the last entry
  always_comb begin
    data_bytes = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      data_bytes[2*i]   = captured[i][REPAIR_ENTRY_WIDTH-1-:GF_WIDTH];
      data_bytes[2*i+1] = captured[i][GF_WIDTH-1:0];
    end
    record = '0;
    for (int unsigned i = 0; i < RECORD_DATA_BYTES; i++) begin
      record[i] = data_bytes[i];
    end
    for (int unsigned i = 0; i < PARITY_BYTES; i++) begin
      record[RECORD_DATA_BYTES+i] = encode_parity_i[i];
    end
  end

  always_comb begin
    record_word = '0;
    for (int unsigned w = 0; w < RECORD_WORDS; w++) begin
      if (word_index_d == WORD_INDEX_WIDTH'(w)) begin
        record_word = {record[4*w], record[4*w+1], record[4*w+2], record[4*w+3]};
      end
    end
  end

  // lowest blank slot
  always_comb begin
    blank_found = 1'b0;
    blank_slot  = '0;
    for (int s = REPAIR_SLOTS - 1; s >= 0; s--) begin
      if (slot_state_i[s] == SLOT_BLANK) begin
        blank_found = 1'b1;
        blank_slot  = SLOT_WIDTH'(s);
      end
    end
  end

  assign accept = req_valid_q && otp_req_ready_i;

  assign seal_ones = word_ones(otp_rsp_i.rdata);

  // returned chain bits, 2S cycles behind their shift strobes
  if (RETURN_DELAY == 0) begin : g_no_return_stages
    assign sample = shift_q && state_q == STATE_READ;
  end else begin : g_return_stages
    logic [RETURN_DELAY-1:0] trail_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trail_q <= '0;
      end else if (begin_program) begin
        trail_q <= '0;
      end else begin
        trail_q <= {trail_q[RETURN_DELAY-2:0], shift_q && state_q == STATE_READ};
      end
    end

    assign sample = trail_q[RETURN_DELAY-1] && state_q == STATE_READ;
  end

  // sequence
  always_comb begin
    state_d       = state_q;
    word_index_d  = word_index_q;
    begin_program = 1'b0;
    load_program  = 1'b0;
    finish        = 1'b0;
    finish_status = PROGRAM_ABORTED;
    case (state_q)
      STATE_BOOT_WAIT: begin
        if (boot_valid_i) state_d = STATE_BOOT_SHIFT;
        else if (boot_none_i) state_d = STATE_IDLE;
      end
      STATE_BOOT_SHIFT: begin
        if (issued_q == COUNT_WIDTH'(CHAIN_LENGTH - 1)) state_d = STATE_BOOT_UPDATE;
      end
      STATE_BOOT_UPDATE: state_d = STATE_BOOT_SETTLE;
      STATE_BOOT_SETTLE: begin
        if (issued_q == COUNT_WIDTH'(CFG.MBIST_BUS_STAGES)) state_d = STATE_IDLE;
      end
      STATE_IDLE: begin
        if (program_start_i || held_q) begin
          finish = 1'b1;
          if (abort_i || held_abort_q) finish_status = PROGRAM_ABORTED;
          else if (lifecycle_i == LC_RETURNED) finish_status = PROGRAM_REFUSED;
          else if (!dirty_q) finish_status = PROGRAM_NOTHING;
          else if (!blank_found) finish_status = PROGRAM_NO_SLOT;
          else begin
            finish        = 1'b0;
            begin_program = 1'b1;
            state_d       = STATE_READ;
          end
        end
      end
      STATE_READ: begin
        if (abort_i) begin
          finish  = 1'b1;
          state_d = STATE_IDLE;
        end else if (sample && received_q == COUNT_WIDTH'(CHAIN_LENGTH - 1)) begin
          state_d = STATE_ENCODE;
        end
      end
      STATE_ENCODE: begin
        if (abort_i) begin
          finish  = 1'b1;
          state_d = STATE_IDLE;
        end else if (encode_done_i) begin
          load_program = 1'b1;
          word_index_d = '0;
          state_d      = STATE_OFFER_PROGRAM;
        end
      end
      STATE_OFFER_PROGRAM: begin
        if (abort_i) state_d = STATE_DRAIN;
        else if (accept) state_d = STATE_OFFER_READ;
      end
      STATE_OFFER_READ: begin
        if (abort_i) state_d = STATE_DRAIN;
        else if (accept) state_d = STATE_WAIT;
      end
      STATE_WAIT: begin
        if (abort_i) begin
          state_d = STATE_DRAIN;
        end else if (outstanding_q == '0) begin
          if (fail_q != PROGRAM_NONE || word_index_q == SEAL_INDEX) begin
            finish        = 1'b1;
            finish_status = fail_q != PROGRAM_NONE ? fail_q : PROGRAM_DONE;
            state_d       = STATE_IDLE;
          end else begin
            load_program = 1'b1;
            word_index_d = word_index_q == WORD_INDEX_WIDTH'(RECORD_WORDS - 1) ?
                SEAL_INDEX : word_index_q + 1'b1;
            state_d = STATE_OFFER_PROGRAM;
          end
        end
      end
      STATE_DRAIN: begin
        if (!req_valid_q && outstanding_q == '0) begin
          finish  = 1'b1;
          state_d = STATE_IDLE;
        end
      end
      // state_q is reset to a listed state and only loaded with listed states
      // verilator coverage_off
      default:           state_d = STATE_IDLE;
      // verilator coverage_on
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= STATE_BOOT_WAIT;
      word_index_q <= '0;
      slot_q       <= '0;
    end else begin
      state_q      <= state_d;
      word_index_q <= word_index_d;
      if (begin_program) slot_q <= blank_slot;
    end
  end

  // A start that arrives while an aborted program drains is served once the drain has given
  // the aborted start its done. An abort in the meantime ends the held start unserved.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      held_abort_q <= 1'b0;
    end else if (state_q == STATE_DRAIN) begin
      if (program_start_i) held_q <= 1'b1;
      if (abort_i && (program_start_i || held_q)) held_abort_q <= 1'b1;
    end else begin
      held_q       <= 1'b0;
      held_abort_q <= 1'b0;
    end
  end

  // chain strobes and image
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_q    <= '0;
      issued_q   <= '0;
      received_q <= '0;
      capture_q  <= 1'b0;
      shift_q    <= 1'b0;
      update_q   <= 1'b0;
      si_q       <= 1'b0;
    end else begin
      capture_q <= begin_program;
      shift_q   <= 1'b0;
      update_q  <= state_q == STATE_BOOT_UPDATE;
      si_q      <= 1'b0;
      case (state_q)
        STATE_BOOT_WAIT: begin
          if (boot_valid_i) image_q <= boot_image;
          issued_q <= '0;
        end
        STATE_BOOT_SHIFT: begin
          shift_q  <= 1'b1;
          si_q     <= image_q[0];
          image_q  <= image_q >> 1;
          issued_q <= issued_q + 1'b1;
        end
        STATE_BOOT_UPDATE: issued_q <= '0;
        STATE_BOOT_SETTLE: issued_q <= issued_q + 1'b1;
        STATE_IDLE: begin
          issued_q   <= '0;
          received_q <= '0;
        end
        STATE_READ: begin
          if (!abort_i && issued_q != COUNT_WIDTH'(CHAIN_LENGTH)) begin
            shift_q  <= 1'b1;
            issued_q <= issued_q + 1'b1;
          end
          if (sample) begin
            image_q    <= {chain_ret_i, image_q[CHAIN_LENGTH-1:1]};
            received_q <= received_q + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // encoder feed, a start alone and then the data bytes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encode_start_q <= 1'b0;
      encode_valid_q <= 1'b0;
      encode_byte_q  <= '0;
      byte_index_q   <= '0;
    end else begin
      encode_start_q <= state_q == STATE_READ && state_d == STATE_ENCODE;
      encode_valid_q <= 1'b0;
      if (state_q != STATE_ENCODE) begin
        byte_index_q <= '0;
      end else if (!abort_i && byte_index_q != BYTE_INDEX_WIDTH'(RECORD_DATA_BYTES)) begin
        encode_valid_q <= 1'b1;
        encode_byte_q  <= data_bytes[byte_index_q[BYTE_INDEX_WIDTH-2:0]];
        byte_index_q   <= byte_index_q + 1'b1;
      end
    end
  end

  // otp requests: each word's program, then its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      expected_q  <= '0;
    end else if (load_program) begin
      req_valid_q <= 1'b1;
      req_q.write <= 1'b1;
      req_q.addr  <= OTP_REPAIR_BASE + OTP_ADDR_WIDTH'({slot_q, word_index_d});
      req_q.wdata <= word_index_d == SEAL_INDEX ? SEAL_PATTERN : record_word;
      expected_q  <= word_index_d == SEAL_INDEX ? SEAL_PATTERN : record_word;
    end else if (accept && state_q == STATE_OFFER_PROGRAM && !abort_i) begin
      req_q.write <= 1'b0;
      req_q.wdata <= '0;
    end else if (accept) begin
      req_valid_q <= 1'b0;
    end
  end

  assign otp_req_valid_o = req_valid_q;
  assign otp_req_o       = req_q;

  // responses, in order: the program's first, then the read's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q   <= '0;
      read_response_q <= 1'b0;
      fail_q          <= PROGRAM_NONE;
    end else begin
      if (accept && !otp_rsp_valid_i) outstanding_q <= outstanding_q + 1'b1;
      else if (!accept && otp_rsp_valid_i) outstanding_q <= outstanding_q - 1'b1;

      if (load_program) read_response_q <= 1'b0;
      else if (otp_rsp_valid_i) read_response_q <= !read_response_q;

      if (begin_program) begin
        fail_q <= PROGRAM_NONE;
      end else if (otp_rsp_valid_i && fail_q == PROGRAM_NONE) begin
        if (otp_rsp_i.error) begin
          fail_q <= PROGRAM_OTP_ERROR;
        end else if (read_response_q) begin
          if (word_index_q == SEAL_INDEX ? seal_ones < WORD_ONES_WIDTH'(REPAIR_SEAL_THRESHOLD) :
              otp_rsp_i.rdata != expected_q) begin
            fail_q <= PROGRAM_MISMATCH;
          end
        end
      end
    end
  end

  // status, dirty flag and boot done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= PROGRAM_NONE;
      dirty_q       <= 1'b0;
      programming_q <= 1'b0;
      done_q        <= 1'b0;
      boot_done_q   <= 1'b0;
    end else begin
      done_q <= finish;
      if (finish) status_q <= finish_status;
      if (dirty_set_i) dirty_q <= 1'b1;
      else if (finish && finish_status == PROGRAM_DONE) dirty_q <= 1'b0;
      if (begin_program) programming_q <= 1'b1;
      else if (finish) programming_q <= 1'b0;
      if (state_q inside {STATE_BOOT_WAIT, STATE_BOOT_SETTLE} && state_d == STATE_IDLE) begin
        boot_done_q <= 1'b1;
      end
    end
  end

  always_comb begin
    status_o                = '0;
    status_o.program_status = status_q;
    status_o.dirty          = dirty_q;
    status_o.programming    = programming_q;
  end

  assign boot_done_o     = boot_done_q;
  assign program_done_o  = done_q;
  assign chain_capture_o = capture_q;
  assign chain_shift_o   = shift_q;
  assign chain_update_o  = update_q;
  assign chain_si_o      = si_q;
  assign encode_start_o  = encode_start_q;
  assign encode_valid_o  = encode_valid_q;
  assign encode_byte_o   = encode_byte_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (ENTRIES >= 1 && 2 * ENTRIES <= RECORD_DATA_BYTES)
    else $fatal(1, "the repair entries must fit the 32 data bytes of a record");
    assert (RECORD_WORDS < REPAIR_SLOT_WORDS)
    else $fatal(1, "a record and its seal must fit one slot");
  end

  program_in_repair_area_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && otp_req_o.write |->
      otp_req_o.addr >= OTP_REPAIR_BASE && otp_req_o.addr <= OTP_REPAIR_LAST)
  else $error("repair program outside the repair slots");

  request_in_repair_area_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o |-> otp_req_o.addr >= OTP_REPAIR_BASE && otp_req_o.addr <= OTP_REPAIR_LAST)
  else $error("repair read outside the repair slots");

  request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && !otp_req_ready_i |=> otp_req_valid_o && $stable(
      otp_req_o
  ))
  else $error("otp request changed before it was accepted");

  outstanding_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OUTSTANDING_WIDTH'(MAX_OUTSTANDING));

  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) otp_rsp_valid_i |-> outstanding_q != '0)
  else $error("otp response without a request");

  no_request_after_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == STATE_DRAIN && otp_req_valid_o |-> $past(
      otp_req_valid_o && !otp_req_ready_i
  ))
  else $error("otp request offered after an abort");

  strobes_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {chain_capture_o, chain_shift_o, chain_update_o}
  ));

  no_update_while_programming_a :
  assert property (@(posedge clk) disable iff (!rst_n) chain_update_o |-> !programming_q)
  else $error("repair chain updated during a program");

  zeros_shifted_in_a :
  assert property (@(posedge clk) disable iff (!rst_n) programming_q |-> !chain_si_o);

  boot_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      boot_valid_i || boot_none_i |-> state_q == STATE_BOOT_WAIT)
  else $error("boot entries after the boot load");

  program_start_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      program_start_i |-> state_q == STATE_IDLE || (state_q == STATE_DRAIN && !held_q))
  else $error("program start before the boot load, during a program or beside a held start");

  held_start_served_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q && state_q == STATE_IDLE |-> !program_start_i && (finish || begin_program));

  boot_done_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) boot_done_o |=> boot_done_o);

  cp_abort_in_chain_read :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == STATE_READ && abort_i);

  cp_start_held_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == STATE_DRAIN && program_start_i);

  cp_held_start_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) held_abort_q && state_q == STATE_IDLE);

  cp_abort_with_otp_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == STATE_DRAIN && outstanding_q != '0);

  cp_readback_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == PROGRAM_MISMATCH);

  cp_record_sealed :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == PROGRAM_DONE);

  cp_program_nothing :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == PROGRAM_NOTHING);

  cp_program_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == PROGRAM_NO_SLOT);

  cp_program_otp_error :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == PROGRAM_OTP_ERROR);

  cp_program_refused :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == PROGRAM_REFUSED);

  cp_program_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == PROGRAM_ABORTED);
`endif

endmodule
