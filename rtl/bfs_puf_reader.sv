module bfs_puf_reader #(
    parameter bfs_pkg::cfg_t CFG       = bfs_pkg::CFG_DEFAULT,
    parameter type           puf_req_t = bfs_pkg::puf_req_t,
    parameter type           puf_rsp_t = bfs_pkg::puf_rsp_t,
    parameter type           otp_req_t = bfs_pkg::otp_req_t,
    parameter type           otp_rsp_t = bfs_pkg::otp_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic scan_start_i,
    input logic helper_start_i,
    input logic check_start_i,
    input logic read_start_i,
    input logic seal_start_i,
    input logic [bfs_pkg::PUF_SLOT_INDEX_WIDTH-1:0] slot_i,
    input logic stop_i,
    input logic [bfs_pkg::record_words(CFG)-1:0][bfs_pkg::OTP_DATA_WIDTH-1:0] code_i,
    input logic [bfs_pkg::KEY_WIDTH-1:0] check_i,
    output logic busy_o,
    output logic otp_error_o,
    output logic mismatch_o,
    output logic nonzero_o,
    output logic vote_valid_o,
    output logic vote_last_copy_o,
    output logic vote_last_word_o,
    output logic [bfs_pkg::PUF_DATA_WIDTH-1:0] vote_puf_o,
    output logic [bfs_pkg::PUF_DATA_WIDTH-1:0] vote_offset_o,
    input logic [bfs_pkg::PUF_DATA_WIDTH-1:0] helper_i,
    output logic check_valid_o,
    output logic [$clog2(bfs_pkg::PUF_CHECK_WORDS)-1:0] check_index_o,
    output logic [bfs_pkg::OTP_DATA_WIDTH-1:0] check_word_o,
    output logic program_issued_o,
    output logic seal_issued_o,
    output logic sealed_o,
    output logic puf_req_valid_o,
    input logic puf_req_ready_i,
    output puf_req_t puf_req_o,
    input logic puf_rsp_valid_i,
    input puf_rsp_t puf_rsp_i,
    output logic otp_req_valid_o,
    input logic otp_req_ready_i,
    output otp_req_t otp_req_o,
    input logic otp_rsp_valid_i,
    input otp_rsp_t otp_rsp_i
);

  import bfs_pkg::*;

  localparam int unsigned REPEAT = CFG.PUF_REPEAT;
  localparam int unsigned RECORD_WORDS = record_words(CFG);
  localparam int unsigned HELPER_WORDS = puf_helper_words(CFG);
  localparam int unsigned DEPTH = PUF_MAX_OUTSTANDING;
  localparam int unsigned POINTER_WIDTH = unsigned'($clog2(DEPTH));
  localparam int unsigned COUNT_WIDTH = unsigned'($clog2(DEPTH + 1));
  localparam int unsigned INDEX_WIDTH = PUF_ADDR_WIDTH;
  localparam int unsigned COPY_WIDTH = PUF_VOTE_WIDTH;
  localparam int unsigned WORD_WIDTH = unsigned'($clog2(RECORD_WORDS));
  localparam int unsigned CODE_ENTRIES = 2 ** WORD_WIDTH;
  localparam int unsigned CHECK_WIDTH = unsigned'($clog2(PUF_CHECK_WORDS));
  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(PUF_SLOT_WORDS - 1);
  localparam logic [INDEX_WIDTH-1:0] SEAL_INDEX = INDEX_WIDTH'(PUF_SLOT_WORDS - 1);
  localparam logic [INDEX_WIDTH-1:0] CHECK_BASE = INDEX_WIDTH'(HELPER_WORDS);
  localparam logic [OTP_DATA_WIDTH-1:0] SEAL_PATTERN = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    JOB_IDLE   = 3'd0,
    JOB_SCAN   = 3'd1,
    JOB_HELPER = 3'd2,
    JOB_CHECK  = 3'd3,
    JOB_READ   = 3'd4,
    JOB_SEAL   = 3'd5
  } job_e;

  // what the response of each OTP request is checked against
  typedef enum logic [2:0] {
    KIND_PROGRAM      = 3'd0,
    KIND_SEAL_PROGRAM = 3'd1,
    KIND_READ_BACK    = 3'd2,
    KIND_SEAL_READ    = 3'd3,
    KIND_SCAN         = 3'd4,
    KIND_HELPER       = 3'd5,
    KIND_CHECK_VALUE  = 3'd6
  } kind_e;

  typedef struct packed {
    kind_e                     kind;
    logic [OTP_DATA_WIDTH-1:0] expected;
  } tag_t;

  // slot word i = r x W + w of copy r of code word w
  typedef struct packed {
    logic [INDEX_WIDTH-1:0] index;
    logic [COPY_WIDTH-1:0]  copy;
    logic [WORD_WIDTH-1:0]  word;
  } position_t;

  typedef logic [CODE_ENTRIES-1:0][OTP_DATA_WIDTH-1:0] code_table_t;

  // copies of one code word in turn, then the next code word
  function automatic position_t step_interleaved(position_t position);
    position_t next;
    next = position;
    if (position.copy == COPY_WIDTH'(REPEAT - 1)) begin
      next.copy  = '0;
      next.word  = position.word + 1'b1;
      next.index = INDEX_WIDTH'(position.word) + 1'b1;
    end else begin
      next.copy  = position.copy + 1'b1;
      next.index = position.index + INDEX_WIDTH'(RECORD_WORDS);
    end
    return next;
  endfunction

  // slot words in order, with the code word of each
  function automatic position_t step_linear(position_t position);
    position_t next;
    next       = position;
    next.index = position.index + 1'b1;
    next.word  = position.word == WORD_WIDTH'(RECORD_WORDS - 1) ? '0 : position.word + 1'b1;
    return next;
  endfunction

  function automatic logic interleaved_last(logic [COPY_WIDTH-1:0] copy,
                                            logic [WORD_WIDTH-1:0] word);
    return word == WORD_WIDTH'(RECORD_WORDS - 1) && copy == COPY_WIDTH'(REPEAT - 1);
  endfunction

  job_e                                   job_q;
  logic                                   stopping_q;
  logic                                   stop;
  logic                                   otp_error_q;
  logic                                   mismatch_q;
  logic                                   nonzero_q;
  logic        [PUF_SLOT_INDEX_WIDTH-1:0] slot_q;
  logic                                   start;

  // otp issue
  position_t                              otp_position_q;
  logic                                   otp_second_q;
  logic                                   otp_tail_q;
  logic        [         CHECK_WIDTH-1:0] otp_check_q;
  logic                                   otp_end_q;
  logic        [      OTP_DATA_WIDTH-1:0] expected_q;
  logic                                   otp_valid_q;
  otp_req_t                               otp_req_q;
  tag_t                                   otp_tag_q;
  logic                                   otp_accept;
  logic                                   otp_load;
  logic                                   otp_next_valid;
  logic                                   otp_next_write;
  logic        [         INDEX_WIDTH-1:0] otp_next_index;
  logic        [      OTP_DATA_WIDTH-1:0] otp_next_wdata;
  kind_e                                  otp_next_kind;
  logic                                   otp_next_takes_puf;
  logic                                   otp_next_last;
  logic        [         COUNT_WIDTH-1:0] otp_outstanding;
  logic                                   otp_room_idle;
  logic                                   otp_room_taken;

  // otp responses, each beside the tag of its request
  tag_t                                   tags_q             [DEPTH];
  otp_rsp_t                               otp_data_q         [DEPTH];
  logic        [       POINTER_WIDTH-1:0] tag_write_q;
  logic        [       POINTER_WIDTH-1:0] otp_write_q;
  logic        [       POINTER_WIDTH-1:0] otp_read_q;
  logic        [         COUNT_WIDTH-1:0] otp_flight_q;
  logic        [         COUNT_WIDTH-1:0] otp_held_q;
  tag_t                                   otp_head_tag;
  otp_rsp_t                               otp_head;
  logic                                   otp_pop;
  logic        [               DEPTH-1:0] seal_ones_q;
  logic                                   response_sealed;
  logic                                   head_sealed;
  logic                                   head_error;
  logic                                   head_mismatch;
  logic                                   seal_program_ok_q;

  // puf issue and responses
  position_t                              puf_position_q;
  logic                                   puf_end_q;
  logic                                   puf_valid_q;
  puf_req_t                               puf_req_q;
  logic                                   puf_accept;
  logic                                   puf_load;
  logic        [         COUNT_WIDTH-1:0] puf_outstanding;
  logic                                   puf_room_idle;
  logic                                   puf_room_taken;
  puf_rsp_t                               puf_data_q         [DEPTH];
  logic        [       POINTER_WIDTH-1:0] puf_write_q;
  logic        [       POINTER_WIDTH-1:0] puf_read_q;
  logic        [         COUNT_WIDTH-1:0] puf_flight_q;
  logic        [         COUNT_WIDTH-1:0] puf_held_q;
  logic                                   puf_head_valid;
  logic        [      PUF_DATA_WIDTH-1:0] puf_head;
  logic                                   puf_pop;

  // pairs to the voter and key check words
  code_table_t                            code_table;
  position_t                              vote_position_q;
  logic        [         CHECK_WIDTH-1:0] check_pop_q;
  logic                                   pair;

  assign start = scan_start_i || helper_start_i || check_start_i || read_start_i || seal_start_i;
  assign stop  = stopping_q || stop_i || head_error || head_mismatch;

  // next otp request of the job
  always_comb begin
    otp_next_valid     = 1'b0;
    otp_next_write     = 1'b0;
    otp_next_index     = otp_position_q.index;
    otp_next_wdata     = '0;
    otp_next_kind      = KIND_SCAN;
    otp_next_takes_puf = 1'b0;
    otp_next_last      = 1'b0;
    case (job_q)
      JOB_SCAN: begin
        otp_next_valid = !otp_end_q;
        otp_next_last  = otp_position_q.index == LAST_INDEX;
      end
      JOB_HELPER: begin
        if (otp_second_q) begin
          otp_next_valid = 1'b1;
          otp_next_kind  = KIND_READ_BACK;
          otp_next_last  = otp_position_q.index == INDEX_WIDTH'(HELPER_WORDS - 1);
        end else begin
          otp_next_valid     = !otp_end_q && puf_head_valid;
          otp_next_write     = 1'b1;
          otp_next_wdata     = helper_i;
          otp_next_kind      = KIND_PROGRAM;
          otp_next_takes_puf = 1'b1;
        end
      end
      JOB_CHECK: begin
        otp_next_valid = !otp_end_q;
        otp_next_index = CHECK_BASE + INDEX_WIDTH'(otp_check_q);
        otp_next_write = !otp_second_q;
        otp_next_wdata = otp_second_q ? '0 : check_i[KEY_WIDTH-1-OTP_DATA_WIDTH*otp_check_q-:OTP_DATA_WIDTH];
        otp_next_kind = otp_second_q ? KIND_READ_BACK : KIND_PROGRAM;
        otp_next_last = otp_second_q && otp_check_q == CHECK_WIDTH'(PUF_CHECK_WORDS - 1);
      end
      JOB_READ: begin
        otp_next_valid = !otp_end_q;
        if (otp_tail_q) begin
          otp_next_index = CHECK_BASE + INDEX_WIDTH'(otp_check_q);
          otp_next_kind  = KIND_CHECK_VALUE;
          otp_next_last  = otp_check_q == CHECK_WIDTH'(PUF_CHECK_WORDS - 1);
        end else begin
          otp_next_kind = KIND_HELPER;
        end
      end
      JOB_SEAL: begin
        otp_next_valid = !otp_end_q;
        otp_next_index = SEAL_INDEX;
        otp_next_write = !otp_second_q;
        otp_next_wdata = otp_second_q ? '0 : SEAL_PATTERN;
        otp_next_kind  = otp_second_q ? KIND_SEAL_READ : KIND_SEAL_PROGRAM;
        otp_next_last  = otp_second_q;
      end
      default: ;
    endcase
  end

  // a request is taken into the register once it can be accepted without a fifth outstanding
  assign otp_accept = otp_valid_q && otp_req_ready_i;

  // The room is worked out from the flops for both outcomes of the cycle, so that the ready
  // input only selects between them ahead of the pop and the wide clears that it drives.
  assign otp_outstanding = otp_flight_q + otp_held_q;
  assign otp_room_idle = otp_outstanding < COUNT_WIDTH'(DEPTH);
  assign otp_room_taken = otp_outstanding + 1'b1 < COUNT_WIDTH'(DEPTH);
  assign otp_load = otp_next_valid && !stop &&
      (otp_valid_q ? otp_req_ready_i && otp_room_taken : otp_room_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_valid_q <= 1'b0;
      otp_req_q   <= '0;
      otp_tag_q   <= '0;
    end else if (otp_load) begin
      otp_valid_q        <= 1'b1;
      otp_req_q.write    <= otp_next_write;
      otp_req_q.addr     <= OTP_PUF_BASE | OTP_ADDR_WIDTH'({slot_q, otp_next_index});
      otp_req_q.wdata    <= otp_next_wdata;
      otp_tag_q.kind     <= otp_next_kind;
      otp_tag_q.expected <= otp_next_kind == KIND_READ_BACK ? expected_q : '0;
    end else if (otp_accept) begin
      otp_valid_q <= 1'b0;
      otp_req_q   <= '0;
      otp_tag_q   <= '0;
    end
  end

  assign otp_req_valid_o = otp_valid_q;
  assign otp_req_o       = otp_req_q;

  // issue position of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_position_q <= '0;
      otp_second_q   <= 1'b0;
      otp_tail_q     <= 1'b0;
      otp_check_q    <= '0;
      otp_end_q      <= 1'b0;
      expected_q     <= '0;
    end else if (start) begin
      otp_position_q <= '0;
      otp_second_q   <= 1'b0;
      otp_tail_q     <= 1'b0;
      otp_check_q    <= '0;
      otp_end_q      <= 1'b0;
      expected_q     <= '0;
    end else if (otp_load) begin
      if (otp_next_last) otp_end_q <= 1'b1;
      if (otp_next_write) expected_q <= otp_next_wdata;
      case (job_q)
        JOB_SCAN: otp_position_q <= step_linear(otp_position_q);
        JOB_HELPER: begin
          otp_second_q <= !otp_second_q;
          if (otp_second_q) otp_position_q <= step_linear(otp_position_q);
        end
        JOB_CHECK: begin
          otp_second_q <= !otp_second_q;
          if (otp_second_q) otp_check_q <= otp_check_q + 1'b1;
        end
        JOB_READ: begin
          if (otp_tail_q) begin
            otp_check_q <= otp_check_q + 1'b1;
          end else begin
            otp_tail_q     <= interleaved_last(otp_position_q.copy, otp_position_q.word);
            otp_position_q <= step_interleaved(otp_position_q);
          end
        end
        JOB_SEAL: otp_second_q <= 1'b1;
        // a load needs a job's next request, which no job raises while idle
        // verilator coverage_off
        default:  ;
        // verilator coverage_on
      endcase
    end
  end

  // otp response ring: tags enter at acceptance, data at the response
  assign otp_head_tag = tags_q[otp_read_q];
  assign otp_head = otp_data_q[otp_read_q];

  // Ones are counted as a response arrives, because a count behind the ring's read pointer
  // would be the longest path into the PUF word ring.
  assign response_sealed = word_ones(otp_rsp_i.rdata) >= WORD_ONES_WIDTH'(PUF_SEAL_THRESHOLD);
  assign head_sealed = seal_ones_q[otp_read_q];

  assign pair = job_q == JOB_READ && !stopping_q && otp_held_q != '0
             && otp_head_tag.kind == KIND_HELPER && puf_head_valid && !otp_head.error;
  assign otp_pop = otp_held_q != '0 && (stopping_q || otp_head_tag.kind != KIND_HELPER
                                        || otp_head.error || pair);
  assign head_error = otp_pop && !stopping_q && otp_head.error;
  assign head_mismatch = otp_pop && !stopping_q && !otp_head.error
      && ((otp_head_tag.kind == KIND_READ_BACK && otp_head.rdata != otp_head_tag.expected)
          || (otp_head_tag.kind == KIND_SEAL_READ
              && !head_sealed));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        tags_q[i]     <= '0;
        otp_data_q[i] <= '0;
      end
      tag_write_q  <= '0;
      otp_write_q  <= '0;
      otp_read_q   <= '0;
      otp_flight_q <= '0;
      otp_held_q   <= '0;
    end else begin
      if (otp_accept) begin
        tags_q[tag_write_q] <= otp_tag_q;
        tag_write_q         <= tag_write_q + 1'b1;
      end
      if (otp_rsp_valid_i) begin
        otp_data_q[otp_write_q] <= otp_rsp_i;
        otp_write_q             <= otp_write_q + 1'b1;
      end
      if (otp_pop) begin
        tags_q[otp_read_q]     <= '0;
        otp_data_q[otp_read_q] <= '0;
        otp_read_q             <= otp_read_q + 1'b1;
      end
      if (otp_accept && !otp_rsp_valid_i) otp_flight_q <= otp_flight_q + 1'b1;
      else if (!otp_accept && otp_rsp_valid_i) otp_flight_q <= otp_flight_q - 1'b1;
      if (otp_rsp_valid_i && !otp_pop) otp_held_q <= otp_held_q + 1'b1;
      else if (!otp_rsp_valid_i && otp_pop) otp_held_q <= otp_held_q - 1'b1;
    end
  end

  // seal flags of the ring entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_ones_q <= '0;
    end else begin
      if (otp_rsp_valid_i) seal_ones_q[otp_write_q] <= response_sealed;
      if (otp_pop) seal_ones_q[otp_read_q] <= 1'b0;
    end
  end

  // puf reads, in the order of the helper reads
  assign puf_accept = puf_valid_q && puf_req_ready_i;
  assign puf_outstanding = puf_flight_q + puf_held_q;
  assign puf_room_idle = puf_outstanding < COUNT_WIDTH'(DEPTH);
  assign puf_room_taken = puf_outstanding + 1'b1 < COUNT_WIDTH'(DEPTH);
  assign puf_load = (job_q == JOB_HELPER || job_q == JOB_READ) && !puf_end_q && !stop &&
      (puf_valid_q ? puf_req_ready_i && puf_room_taken : puf_room_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      puf_valid_q    <= 1'b0;
      puf_req_q      <= '0;
      puf_position_q <= '0;
      puf_end_q      <= 1'b0;
    end else begin
      if (puf_load) begin
        puf_valid_q    <= 1'b1;
        puf_req_q.addr <= puf_position_q.index;
      end else if (puf_accept) begin
        puf_valid_q <= 1'b0;
        puf_req_q   <= '0;
      end
      if (start) begin
        puf_position_q <= '0;
        puf_end_q      <= 1'b0;
      end else if (puf_load && job_q == JOB_HELPER) begin
        puf_position_q <= step_linear(puf_position_q);
        puf_end_q      <= puf_position_q.index == INDEX_WIDTH'(HELPER_WORDS - 1);
      end else if (puf_load) begin
        puf_position_q <= step_interleaved(puf_position_q);
        puf_end_q      <= interleaved_last(puf_position_q.copy, puf_position_q.word);
      end
    end
  end

  assign puf_req_valid_o = puf_valid_q;
  assign puf_req_o = puf_req_q;

  assign puf_head_valid = puf_held_q != '0;
  assign puf_head = puf_data_q[puf_read_q].data;
  assign puf_pop = puf_head_valid && (stopping_q || pair || (otp_load && otp_next_takes_puf));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        puf_data_q[i] <= '0;
      end
      puf_write_q  <= '0;
      puf_read_q   <= '0;
      puf_flight_q <= '0;
      puf_held_q   <= '0;
    end else begin
      if (puf_rsp_valid_i) begin
        puf_data_q[puf_write_q] <= puf_rsp_i;
        puf_write_q             <= puf_write_q + 1'b1;
      end
      if (puf_pop) begin
        puf_data_q[puf_read_q] <= '0;
        puf_read_q             <= puf_read_q + 1'b1;
      end
      if (puf_accept && !puf_rsp_valid_i) puf_flight_q <= puf_flight_q + 1'b1;
      else if (!puf_accept && puf_rsp_valid_i) puf_flight_q <= puf_flight_q - 1'b1;
      if (puf_rsp_valid_i && !puf_pop) puf_held_q <= puf_held_q + 1'b1;
      else if (!puf_rsp_valid_i && puf_pop) puf_held_q <= puf_held_q - 1'b1;
    end
  end

  // voter feed: PUF word with the helper word, or with the code word while enrolling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_position_q <= '0;
      check_pop_q     <= '0;
    end else if (start) begin
      vote_position_q <= '0;
      check_pop_q     <= '0;
    end else begin
      if (pair) vote_position_q <= step_interleaved(vote_position_q);
      if (otp_pop && otp_head_tag.kind == KIND_CHECK_VALUE) check_pop_q <= check_pop_q + 1'b1;
    end
  end

  assign vote_valid_o = pair;
  assign vote_last_copy_o = vote_position_q.copy == COPY_WIDTH'(REPEAT - 1);
  assign vote_last_word_o = vote_position_q.word == WORD_WIDTH'(RECORD_WORDS - 1);
  assign vote_puf_o = puf_head;
  // otp_position_q.word never passes the last code word. The read still covers every value of the
  // field, with the first word repeated past the end, because each synthesis run builds a read past
  // the end of code_i differently, and the equivalence proof of the routed netlist then stays open.
  assign code_table = code_table_t'({{(CODE_ENTRIES - RECORD_WORDS) {code_i[0]}}, code_i});
  assign vote_offset_o = job_q == JOB_HELPER ? code_table[otp_position_q.word] : otp_head.rdata;

  assign check_valid_o = otp_pop && !stopping_q && !otp_head.error
                      && otp_head_tag.kind == KIND_CHECK_VALUE;
  assign check_index_o = check_pop_q;
  assign check_word_o = check_valid_o ? otp_head.rdata : '0;

  // job, results and slot events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q             <= JOB_IDLE;
      slot_q            <= '0;
      stopping_q        <= 1'b0;
      otp_error_q       <= 1'b0;
      mismatch_q        <= 1'b0;
      nonzero_q         <= 1'b0;
      seal_program_ok_q <= 1'b0;
    end else if (start) begin
      job_q <= scan_start_i ? JOB_SCAN :
               helper_start_i ? JOB_HELPER :
               check_start_i ? JOB_CHECK :
               read_start_i ? JOB_READ : JOB_SEAL;
      slot_q <= slot_i;
      stopping_q <= stop_i;
      otp_error_q <= 1'b0;
      mismatch_q <= 1'b0;
      nonzero_q <= 1'b0;
      seal_program_ok_q <= 1'b0;
    end else if (job_q != JOB_IDLE) begin
      if (stop) stopping_q <= 1'b1;
      if (head_error) otp_error_q <= 1'b1;
      if (head_mismatch) mismatch_q <= 1'b1;
      if (otp_pop && otp_head_tag.kind == KIND_SCAN && otp_head.rdata != '0) nonzero_q <= 1'b1;
      if (otp_pop && otp_head_tag.kind == KIND_SEAL_PROGRAM) seal_program_ok_q <= !otp_head.error;
      if ((otp_end_q || stopping_q) && !otp_valid_q && otp_flight_q == '0 && otp_held_q == '0
          && !puf_valid_q && puf_flight_q == '0 && puf_held_q == '0) begin
        job_q <= JOB_IDLE;
      end
    end
  end

  assign busy_o = job_q != JOB_IDLE;
  assign otp_error_o = otp_error_q;
  assign mismatch_o = mismatch_q;
  assign nonzero_o = nonzero_q;
  assign program_issued_o = otp_accept && otp_req_q.write;
  assign seal_issued_o = otp_accept && otp_req_q.write && otp_tag_q.kind == KIND_SEAL_PROGRAM;
  // a seal read back during a drain still counts, as the OTP macro holds it
  assign sealed_o         = otp_pop && otp_head_tag.kind == KIND_SEAL_READ && !otp_head.error
                         && seal_program_ok_q && head_sealed;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (HELPER_WORDS + PUF_CHECK_WORDS <= PUF_SLOT_WORDS - 1)
    else $fatal(1, "helper words and key check value must leave room for the seal");
    assert (REPEAT < 2 ** COPY_WIDTH)
    else $fatal(1, "PUF_REPEAT must fit the copy counter");
  end

  otp_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && !otp_req_ready_i |=> otp_req_valid_o && $stable(
      otp_req_o
  ))
  else $error("otp request changed before it was accepted");

  puf_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      puf_req_valid_o && !puf_req_ready_i |=> puf_req_valid_o && $stable(
      puf_req_o
  ))
  else $error("puf request changed before it was accepted");

  // the PUF slots end at the top of the nine-bit word space
  otp_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o |-> otp_req_o.addr >= OTP_PUF_BASE)
  else $error("otp request outside the PUF slots");

  puf_address_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      puf_req_valid_o |-> puf_req_o.addr < PUF_ADDR_WIDTH'(HELPER_WORDS))
  else $error("puf read beyond the helper words");

  otp_outstanding_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_flight_q + otp_held_q <= COUNT_WIDTH'(DEPTH));

  puf_outstanding_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      puf_flight_q + puf_held_q <= COUNT_WIDTH'(DEPTH));

  otp_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) otp_rsp_valid_i |-> otp_flight_q != '0)
  else $error("otp response without a request");

  puf_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) puf_rsp_valid_i |-> puf_flight_q != '0)
  else $error("puf response without a request");

  no_offer_after_stop_a :
  assert property (@(posedge clk) disable iff (!rst_n) stopping_q && otp_req_valid_o |-> $past(
      otp_req_valid_o && !otp_req_ready_i
  ))
  else $error("otp request offered after a stop");

  no_puf_offer_after_stop_a :
  assert property (@(posedge clk) disable iff (!rst_n) stopping_q && puf_req_valid_o |-> $past(
      puf_req_valid_o && !puf_req_ready_i
  ))
  else $error("puf request offered after a stop");

  start_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> job_q == JOB_IDLE && $onehot(
      {scan_start_i, helper_start_i, check_start_i, read_start_i, seal_start_i}
  ))
  else $error("reader job started while another runs");

  idle_rings_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_q == JOB_IDLE |-> otp_held_q == '0 && puf_held_q == '0 && !otp_valid_q && !puf_valid_q);

  cp_four_otp_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) otp_flight_q == COUNT_WIDTH'(DEPTH));

  cp_four_puf_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) puf_flight_q == COUNT_WIDTH'(DEPTH));

  cp_stop_with_offer :
  cover property (@(posedge clk) disable iff (!rst_n) stop_i && otp_valid_q && !otp_req_ready_i);

  cp_seal_read_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) sealed_o && stopping_q);
`endif

endmodule
