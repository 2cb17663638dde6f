module bfs_keystore #(
    parameter bfs_pkg::cfg_t CFG   = bfs_pkg::CFG_DEFAULT,
    parameter type           req_t = bfs_pkg::otp_req_t,
    parameter type           rsp_t = bfs_pkg::otp_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output logic otp_req_valid_o,
    input logic otp_req_ready_i,
    output req_t otp_req_o,
    input logic otp_rsp_valid_i,
    input rsp_t otp_rsp_i,
    // programs seen on the otp pins, keep the live copy current
    input logic program_valid_i,
    input logic program_error_i,
    input logic [bfs_pkg::OTP_ADDR_WIDTH-1:0] program_addr_i,
    input logic [bfs_pkg::OTP_DATA_WIDTH-1:0] program_wdata_i,
    output bfs_pkg::keystore_status_t status_o,
    output logic [bfs_pkg::KEY_WIDTH-1:0] test_key_o,
    output logic [bfs_pkg::KEY_WIDTH-1:0] scan_key_o,
    output logic [$clog2(CFG.ATTEMPT_SLOTS+1)-1:0] log_next_slot_o,
    output logic [bfs_pkg::LIFETIME_FAILS_WIDTH-1:0] log_lifetime_fails_o,
    output logic log_full_o,
    output logic lock_permanent_o,
    // repair slots, current from the boot read on
    output bfs_pkg::slot_state_e [bfs_pkg::REPAIR_SLOTS-1:0] slot_state_o,
    output logic boot_valid_o,
    output bfs_pkg::repair_entry_t [bfs_pkg::repair_entries(CFG)-1:0] boot_entries_o,
    output logic boot_none_o,
    output logic repair_fault_o,
    output logic [$clog2(bfs_pkg::REPAIR_SLOTS)-1:0] boot_slot_o,
    // seal states of the PUF slots, from the load's end on
    output logic [bfs_pkg::PUF_SLOTS-1:0] puf_sealed_o,
    // PUF records through the decoder, after the load
    input logic puf_byte_valid_i,
    input logic [bfs_pkg::GF_WIDTH-1:0] puf_byte_i,
    output logic puf_fix_valid_o,
    output logic [$clog2(
bfs_pkg::record_bytes(CFG)/bfs_pkg::RS_CHIEN_POSITIONS+1
)-1:0] puf_fix_group_o,
    output logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] puf_fix_o,
    output logic puf_verdict_valid_o,
    output logic puf_verdict_failed_o,
    output logic [bfs_pkg::PUF_CORRECTED_WIDTH-1:0] puf_verdict_corrected_o
);

  import bfs_pkg::*;

  localparam int unsigned RECORD_BYTES = record_bytes(CFG);
  localparam int unsigned RECORD_WORDS = record_words(CFG);
  localparam int unsigned NUM_RECORDS = 3;
  // the three key records, then one record per repair slot
  localparam int unsigned NUM_DECODES = NUM_RECORDS + REPAIR_SLOTS;
  localparam int unsigned RECORD_WIDTH = unsigned'($clog2(NUM_DECODES + 1));
  localparam logic [RECORD_WIDTH-1:0] RECORD_TEST_KEY = RECORD_WIDTH'(0);
  localparam logic [RECORD_WIDTH-1:0] RECORD_SCAN_KEY = RECORD_WIDTH'(1);
  localparam logic [RECORD_WIDTH-1:0] RECORD_DEVICE = RECORD_WIDTH'(2);
  localparam int unsigned WORD_BYTES = OTP_DATA_WIDTH / GF_WIDTH;
  localparam int unsigned WORD_BYTE_WIDTH = unsigned'($clog2(WORD_BYTES));
  localparam int unsigned ADVANCE_BITS = 3;
  localparam int unsigned SLOTS_PER_WORD = OTP_DATA_WIDTH / 2;
  localparam int unsigned LOG_WORDS = CFG.ATTEMPT_SLOTS / SLOTS_PER_WORD;
  localparam int unsigned KEY_WORDS = KEY_WIDTH / OTP_DATA_WIDTH;
  localparam int unsigned DEVICE_WORDS = DEVICE_ID_WIDTH / OTP_DATA_WIDTH;
  localparam int unsigned BUFFER_DEPTH = OTP_MAX_OUTSTANDING;
  localparam int unsigned WORD_INDEX_WIDTH = unsigned'($clog2(REPAIR_SLOT_WORDS));
  localparam int unsigned REPAIR_SLOT_WIDTH = unsigned'($clog2(REPAIR_SLOTS));
  localparam logic [WORD_INDEX_WIDTH-1:0] SEAL_WORD = WORD_INDEX_WIDTH'(REPAIR_SLOT_WORDS - 1);
  localparam int unsigned BYTE_INDEX_WIDTH = unsigned'($clog2(RECORD_BYTES));
  localparam int unsigned LOG_INDEX_WIDTH = unsigned'($clog2(LOG_WORDS));
  localparam int unsigned SLOT_WIDTH = unsigned'($clog2(CFG.ATTEMPT_SLOTS + 1));
  localparam int unsigned SLOT_INDEX_WIDTH = unsigned'($clog2(SLOTS_PER_WORD));
  localparam int unsigned FAIL_WIDTH = LIFETIME_FAILS_WIDTH;
  localparam int unsigned WORD_FAIL_WIDTH = unsigned'($clog2(SLOTS_PER_WORD + 1));
  localparam int unsigned FAIL_SUM_WIDTH = unsigned'($clog2(CFG.ATTEMPT_SLOTS + 1));
  localparam int unsigned POINTER_WIDTH = unsigned'($clog2(BUFFER_DEPTH));
  localparam int unsigned COUNT_WIDTH = unsigned'($clog2(BUFFER_DEPTH + 1));
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned LIFECYCLE_BYTE = DEVICE_ID_WIDTH / GF_WIDTH;
  localparam int unsigned LIFECYCLE_WORD = LIFECYCLE_BYTE / WORD_BYTES;
  localparam int unsigned LIFECYCLE_LSB = OTP_DATA_WIDTH - GF_WIDTH * (LIFECYCLE_BYTE % WORD_BYTES + 1);
  // records sit at OTP_TEST_KEY_BASE, OTP_SCAN_KEY_BASE and OTP_DEVICE_BASE, 16 words apart
  localparam int unsigned RECORD_STRIDE_LOG2 = 4;
  localparam int unsigned PUF_WORD_WIDTH = unsigned'($clog2(PUF_SLOT_WORDS));
  localparam logic [PUF_WORD_WIDTH-1:0] PUF_SEAL_WORD = PUF_WORD_WIDTH'(PUF_SLOT_WORDS - 1);

  typedef enum logic [2:0] {
    LOAD_RECORDS,
    LOAD_LOG,
    LOAD_ADVANCE,
    LOAD_LOCK,
    LOAD_REPAIR,
    LOAD_PUF,
    LOAD_DONE
  } load_e;

  typedef struct packed {
    load_e                        phase;
    logic [RECORD_WIDTH-1:0]      record;
    logic [REPAIR_SLOT_WIDTH-1:0] slot;
    logic [WORD_INDEX_WIDTH-1:0]  word;
    logic [LOG_INDEX_WIDTH-1:0]   log;
  } cursor_t;

  localparam cursor_t CURSOR_START = '{
      phase: LOAD_RECORDS,
      record: '0,
      slot: '0,
      word: '0,
      log: '0
  };

  function automatic cursor_t cursor_step(cursor_t cursor);
    cursor_t next;
    next = cursor;
    case (cursor.phase)
      LOAD_RECORDS: begin
        if (cursor.word == WORD_INDEX_WIDTH'(RECORD_WORDS - 1)) begin
          next.word = '0;
          if (cursor.record == RECORD_WIDTH'(NUM_RECORDS - 1)) begin
            next.phase = LOAD_LOG;
          end else begin
            next.record = cursor.record + 1'b1;
          end
        end else begin
          next.word = cursor.word + 1'b1;
        end
      end
      LOAD_LOG: begin
        next.log = cursor.log + 1'b1;
        if (cursor.log == LOG_INDEX_WIDTH'(LOG_WORDS - 1)) begin
          next.phase = LOAD_ADVANCE;
        end
      end
      LOAD_ADVANCE: next.phase = LOAD_LOCK;
      // each slot from its seal word, so a slot is known sealed before its record is decided
      LOAD_LOCK: begin
        next.phase = LOAD_REPAIR;
        next.word  = SEAL_WORD;
      end
      LOAD_REPAIR: begin
        next.word = cursor.word + 1'b1;
        if (cursor.word == SEAL_WORD - 1'b1) begin
          next.word = SEAL_WORD;
          next.slot = cursor.slot + 1'b1;
          if (cursor.slot == REPAIR_SLOT_WIDTH'(REPAIR_SLOTS - 1)) begin
            next.phase = LOAD_PUF;
            next.slot  = '0;
          end
        end
      end
      // seal words of the PUF slots only
      LOAD_PUF: begin
        next.slot = cursor.slot + 1'b1;
        if (cursor.slot == REPAIR_SLOT_WIDTH'(PUF_SLOTS - 1)) begin
          next.phase = LOAD_DONE;
        end
      end
      default: next.phase = LOAD_DONE;
    endcase
    return next;
  endfunction

  function automatic logic record_word(load_e phase, logic [WORD_INDEX_WIDTH-1:0] word);
    return phase == LOAD_RECORDS || (phase == LOAD_REPAIR && word < WORD_INDEX_WIDTH'(RECORD_WORDS));
  endfunction

  function automatic logic [OTP_ADDR_WIDTH-1:0] cursor_addr(cursor_t cursor);
    case (cursor.phase)
      LOAD_RECORDS:
      return (OTP_ADDR_WIDTH'(cursor.record) << RECORD_STRIDE_LOG2) | OTP_ADDR_WIDTH'(cursor.word);
      LOAD_LOG: return OTP_ATTEMPT_LOG_BASE | OTP_ADDR_WIDTH'(cursor.log);
      LOAD_ADVANCE: return OTP_LC_ADVANCE;
      LOAD_LOCK: return OTP_PERMANENT_LOCK;
      LOAD_REPAIR: return OTP_REPAIR_BASE | OTP_ADDR_WIDTH'({cursor.slot, cursor.word});
      LOAD_PUF:
      return OTP_PUF_BASE | OTP_ADDR_WIDTH'({cursor.slot[PUF_SLOT_INDEX_WIDTH-1:0], PUF_SEAL_WORD});
      default: return OTP_PERMANENT_LOCK;
    endcase
  endfunction

  cursor_t                              issue_q;
  cursor_t                              pop_q;
  logic       [        COUNT_WIDTH-1:0] in_flight_q;
  rsp_t                                 buffer_q          [BUFFER_DEPTH];
  logic       [      POINTER_WIDTH-1:0] buffer_write_q;
  logic       [      POINTER_WIDTH-1:0] buffer_read_q;
  logic       [        COUNT_WIDTH-1:0] buffer_count_q;
  logic                                 issue;
  logic                                 pop;
  rsp_t                                 head;
  logic                                 serial_valid_q;
  logic       [     OTP_DATA_WIDTH-1:0] serial_word_q;
  logic       [    WORD_BYTE_WIDTH-1:0] serial_byte_q;
  logic       [   BYTE_INDEX_WIDTH-1:0] record_byte_q;
  logic                                 byte_last;
  logic                                 serial_free;
  logic       [           GF_WIDTH-1:0] serial_data;
  logic                                 record_byte_valid;
  logic       [           GF_WIDTH-1:0] record_byte;
  logic       [       RECORD_WIDTH-1:0] byte_record_q;
  logic       [       RECORD_WIDTH-1:0] verdicts_q;
  logic                                 record_error_q;
  logic                                 otp_error_q;
  logic       [          KEY_WIDTH-1:0] key_q             [           2];
  logic       [    DEVICE_ID_WIDTH-1:0] device_id_q;
  lifecycle_e                           base_lifecycle_q;
  logic       [     OTP_DATA_WIDTH-1:0] log_q             [   LOG_WORDS];
  logic       [       ADVANCE_BITS-1:0] advance_q;
  logic                                 lock_q;
  logic       [    WORD_FAIL_WIDTH-1:0] word_fails_q      [   LOG_WORDS];
  logic       [          LOG_WORDS-1:0] word_open_q;
  logic       [   SLOT_INDEX_WIDTH-1:0] word_first_q      [   LOG_WORDS];
  logic       [         SLOT_WIDTH-1:0] next_slot_q;
  logic       [         FAIL_WIDTH-1:0] lifetime_fails_q;
  logic                                 full_q;
  lifecycle_e                           lifecycle_q;
  logic       [      SETTLE_CYCLES-1:0] settle_q;
  logic                                 done_q;
  logic       [REPAIR_SLOT_BUFFERS-1:0] repair_busy;
  logic                                 repair_wait;
  logic                                 pop_record;
  logic       [          PUF_SLOTS-1:0] puf_sealed_q;

  // read issue, one buffer credit per read
  assign otp_req_valid_o = (issue_q.phase != LOAD_DONE)
                         && ((in_flight_q + buffer_count_q) < COUNT_WIDTH'(BUFFER_DEPTH));
  assign otp_req_o.write = 1'b0;
  assign otp_req_o.addr = cursor_addr(issue_q);
  assign otp_req_o.wdata = '0;
  assign issue = otp_req_valid_o && otp_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= CURSOR_START;
    end else if (issue) begin
      issue_q <= cursor_step(issue_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (issue && !otp_rsp_valid_i) begin
      in_flight_q <= in_flight_q + 1'b1;
    end else if (!issue && otp_rsp_valid_i) begin
      in_flight_q <= in_flight_q - 1'b1;
    end
  end

  // response buffer
  assign head = buffer_q[buffer_read_q];
  assign serial_free = !serial_valid_q || (serial_byte_q == WORD_BYTE_WIDTH'(WORD_BYTES - 1)) || byte_last;
  assign pop_record = record_word(pop_q.phase, pop_q.word);
  // a slot record waits while the slot two below still holds its buffer for corrections
  assign repair_wait = pop_q.phase == LOAD_REPAIR && pop_q.word == '0 && repair_busy[pop_q.slot[0]];
  assign pop = (buffer_count_q != '0) && (!pop_record || serial_free) && !repair_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < BUFFER_DEPTH; i++) begin
        buffer_q[i] <= '0;
      end
      buffer_write_q <= '0;
      buffer_read_q  <= '0;
      buffer_count_q <= '0;
    end else begin
      if (otp_rsp_valid_i) begin
        buffer_q[buffer_write_q] <= otp_rsp_i;
        buffer_write_q           <= buffer_write_q + 1'b1;
      end
      if (pop) begin
        buffer_read_q <= buffer_read_q + 1'b1;
      end
      if (otp_rsp_valid_i && !pop) begin
        buffer_count_q <= buffer_count_q + 1'b1;
      end else if (!otp_rsp_valid_i && pop) begin
        buffer_count_q <= buffer_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= CURSOR_START;
    end else if (pop) begin
      pop_q <= cursor_step(pop_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_error_q <= 1'b0;
    end else if (pop && head.error) begin
      otp_error_q <= 1'b1;
    end
  end

  // byte serializer, drops the pad bytes of the last word
  assign byte_last   = record_byte_q == BYTE_INDEX_WIDTH'(RECORD_BYTES - 1);
  assign serial_data = serial_word_q[OTP_DATA_WIDTH-1-:GF_WIDTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_valid_q <= 1'b0;
      serial_word_q  <= '0;
      serial_byte_q  <= '0;
    end else if (pop && pop_record) begin
      serial_valid_q <= 1'b1;
      serial_word_q  <= head.rdata;
      serial_byte_q  <= '0;
    end else if (serial_valid_q) begin
      serial_valid_q <= !serial_free;
      serial_word_q  <= serial_word_q << GF_WIDTH;
      serial_byte_q  <= serial_byte_q + 1'b1;
    end
  end

  // A PUF byte goes straight into the accumulators and is never registered here, so no key
  // store flop keeps a byte of the PUF secret once its record has ended.
  assign record_byte_valid = serial_valid_q || puf_byte_valid_i;
  assign record_byte = serial_valid_q ? serial_data : puf_byte_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_byte_q <= '0;
    end else if (record_byte_valid) begin
      record_byte_q <= byte_last ? '0 : record_byte_q + 1'b1;
    end
  end

  // Records move through the decoder with their index and kind. A PUF record keeps the index
  // past the last boot record, and its kind bit keeps it away from the key and slot buffers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_record_q <= '0;
    end else if (serial_valid_q && byte_last) begin
      byte_record_q <= byte_record_q + 1'b1;
    end
  end

  localparam int unsigned DEGREE_WIDTH = unsigned'($clog2(CFG.RS_T + 1));
  localparam int unsigned GROUP_WIDTH = unsigned'($clog2(RECORD_BYTES / RS_CHIEN_POSITIONS + 1));
  localparam int unsigned KEY_BYTES = KEY_WIDTH / GF_WIDTH;
  localparam int unsigned LIFECYCLE_WIDTH = $bits(lifecycle_e);
  localparam int unsigned DEVICE_BYTES = DEVICE_ID_WIDTH / GF_WIDTH;
  localparam int unsigned DATA_GROUPS = RECORD_DATA_BYTES / RS_CHIEN_POSITIONS;

  typedef struct packed {
    logic                    puf;
    logic [RECORD_WIDTH-1:0] index;
  } record_tag_t;

  record_tag_t                                        byte_tag;
  logic                                               error_valid;
  logic        [       GROUP_WIDTH-1:0]               error_group;
  logic        [RS_CHIEN_POSITIONS-1:0][GF_WIDTH-1:0] errors;
  record_tag_t                                        error_tag;
  logic                                               verdict_valid;
  record_tag_t                                        verdict_tag;
  logic                                               verdict_failed;
  logic        [      DEGREE_WIDTH-1:0]               verdict_corrected;
  logic                                               boot_error_valid;
  logic                                               boot_verdict_valid;

  assign byte_tag = '{puf: !serial_valid_q, index: byte_record_q};

  bfs_rs_decoder #(
      .CFG  (CFG),
      .tag_t(record_tag_t)
  ) u_decoder (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_i            (record_byte_q == '0),
      .byte_valid_i       (record_byte_valid),
      .byte_i             (record_byte),
      .last_i             (byte_last),
      .tag_i              (byte_tag),
      .error_valid_o      (error_valid),
      .error_group_o      (error_group),
      .error_o            (errors),
      .error_tag_o        (error_tag),
      .verdict_valid_o    (verdict_valid),
      .verdict_tag_o      (verdict_tag),
      .verdict_failed_o   (verdict_failed),
      .verdict_corrected_o(verdict_corrected)
  );

  assign boot_error_valid   = error_valid && !error_tag.puf;
  assign boot_verdict_valid = verdict_valid && !verdict_tag.puf;

  // a repair record that fails is the repair slots' own fault, never a key store error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdicts_q     <= '0;
      record_error_q <= 1'b0;
    end else if (boot_verdict_valid) begin
      verdicts_q <= verdicts_q + 1'b1;
      if (verdict_failed && verdict_tag.index < RECORD_WIDTH'(NUM_RECORDS)) begin
        record_error_q <= 1'b1;
      end
    end
  end

  // record contents, cleared again when the record fails
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q[0]         <= '0;
      key_q[1]         <= '0;
      device_id_q      <= '0;
      base_lifecycle_q <= LC_MANUFACTURING;
    end else begin
      if (pop && pop_q.phase == LOAD_RECORDS) begin
        for (int unsigned word = 0; word < KEY_WORDS; word++) begin
          if (pop_q.word == WORD_INDEX_WIDTH'(word)) begin
            if (pop_q.record == RECORD_TEST_KEY) begin
              key_q[0][KEY_WIDTH-1-OTP_DATA_WIDTH*word-:OTP_DATA_WIDTH] <= head.rdata;
            end
            if (pop_q.record == RECORD_SCAN_KEY) begin
              key_q[1][KEY_WIDTH-1-OTP_DATA_WIDTH*word-:OTP_DATA_WIDTH] <= head.rdata;
            end
          end
        end
        for (int unsigned word = 0; word < DEVICE_WORDS; word++) begin
          if (pop_q.record == RECORD_DEVICE && pop_q.word == WORD_INDEX_WIDTH'(word)) begin
            device_id_q[DEVICE_ID_WIDTH-1-OTP_DATA_WIDTH*word-:OTP_DATA_WIDTH] <= head.rdata;
          end
        end
        if (pop_q.record == RECORD_DEVICE && pop_q.word == WORD_INDEX_WIDTH'(LIFECYCLE_WORD)) begin
          base_lifecycle_q <= lifecycle_e'(head.rdata[LIFECYCLE_LSB+:LIFECYCLE_WIDTH]);
        end
      end
      // corrections, applied before the verdict and undone by the clear if it fails
      if (boot_error_valid) begin
        for (int unsigned b = 0; b < KEY_BYTES; b++) begin
          if (error_group == GROUP_WIDTH'(b / RS_CHIEN_POSITIONS)) begin
            if (error_tag.index == RECORD_TEST_KEY) begin
              key_q[0][KEY_WIDTH-1-GF_WIDTH*b-:GF_WIDTH] <= key_q[0][KEY_WIDTH-1-GF_WIDTH*b-:GF_WIDTH]
                                                         ^ errors[b%RS_CHIEN_POSITIONS];
            end
            if (error_tag.index == RECORD_SCAN_KEY) begin
              key_q[1][KEY_WIDTH-1-GF_WIDTH*b-:GF_WIDTH] <= key_q[1][KEY_WIDTH-1-GF_WIDTH*b-:GF_WIDTH]
                                                         ^ errors[b%RS_CHIEN_POSITIONS];
            end
          end
        end
        for (int unsigned b = 0; b < DEVICE_BYTES; b++) begin
          if (error_tag.index == RECORD_DEVICE
              && error_group == GROUP_WIDTH'(b / RS_CHIEN_POSITIONS)) begin
            device_id_q[DEVICE_ID_WIDTH-1-GF_WIDTH*b-:GF_WIDTH]
                <= device_id_q[DEVICE_ID_WIDTH-1-GF_WIDTH*b-:GF_WIDTH] ^ errors[b%RS_CHIEN_POSITIONS];
          end
        end
        if (error_tag.index == RECORD_DEVICE
            && error_group == GROUP_WIDTH'(LIFECYCLE_BYTE / RS_CHIEN_POSITIONS)) begin
          base_lifecycle_q <= lifecycle_e'(
              base_lifecycle_q ^ errors[LIFECYCLE_BYTE%RS_CHIEN_POSITIONS][LIFECYCLE_WIDTH-1:0]);
        end
      end
      if (boot_verdict_valid && verdict_failed) begin
        case (verdict_tag.index)
          RECORD_TEST_KEY: key_q[0] <= '0;
          RECORD_SCAN_KEY: key_q[1] <= '0;
          RECORD_DEVICE: begin
            device_id_q      <= '0;
            base_lifecycle_q <= LC_MANUFACTURING;
          end
          default:         ;
        endcase
      end
    end
  end

  // live copy of the log, advance and lock words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned word = 0; word < LOG_WORDS; word++) begin
        log_q[word] <= '0;
      end
      advance_q <= '0;
      lock_q    <= 1'b0;
    end else begin
      for (int unsigned word = 0; word < LOG_WORDS; word++) begin
        if (pop && pop_q.phase == LOAD_LOG && pop_q.log == LOG_INDEX_WIDTH'(word)) begin
          log_q[word] <= log_q[word] | head.rdata;
        end
        if (program_valid_i && program_addr_i == (OTP_ATTEMPT_LOG_BASE | OTP_ADDR_WIDTH'(word))) begin
          log_q[word] <= log_q[word] | program_wdata_i;
        end
      end
      if (pop && pop_q.phase == LOAD_ADVANCE) begin
        advance_q <= advance_q | head.rdata[ADVANCE_BITS-1:0];
      end
      if (program_valid_i && program_addr_i == OTP_LC_ADVANCE) begin
        advance_q <= advance_q | program_wdata_i[ADVANCE_BITS-1:0];
      end
      if (pop && pop_q.phase == LOAD_LOCK && |head.rdata) begin
        lock_q <= 1'b1;
      end
      if (program_valid_i && program_addr_i == OTP_PERMANENT_LOCK && |program_wdata_i) begin
        lock_q <= 1'b1;
      end
    end
  end

  // PUF seal words, set once by the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      puf_sealed_q <= '0;
    end else if (pop && pop_q.phase == LOAD_PUF) begin
      for (int unsigned slot = 0; slot < PUF_SLOTS; slot++) begin
        if (pop_q.slot == REPAIR_SLOT_WIDTH'(slot)) begin
          puf_sealed_q[slot] <= word_ones(head.rdata) >= WORD_ONES_WIDTH'(PUF_SEAL_THRESHOLD);
        end
      end
    end
  end

  // log summary per word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned word = 0; word < LOG_WORDS; word++) begin
        word_fails_q[word] <= '0;
        word_first_q[word] <= '0;
      end
      word_open_q <= '0;
    end else begin
      for (int unsigned word = 0; word < LOG_WORDS; word++) begin
        logic [WORD_FAIL_WIDTH-1:0] fails;
        logic [SLOT_INDEX_WIDTH-1:0] first;
        logic open;
        fails = '0;
        first = '0;
        open  = 1'b0;
        for (int unsigned slot = 0; slot < SLOTS_PER_WORD; slot++) begin
          if (!open && !log_q[word][2*slot]) begin
            first = SLOT_INDEX_WIDTH'(slot);
            open  = 1'b1;
          end
          fails = fails + WORD_FAIL_WIDTH'(log_q[word][2*slot] && !log_q[word][2*slot+1]);
        end
        word_fails_q[word] <= fails;
        word_first_q[word] <= first;
        word_open_q[word]  <= open;
      end
    end
  end

  // log summary, lifecycle and lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q      <= '0;
      lifetime_fails_q <= '0;
      full_q           <= 1'b0;
      lifecycle_q      <= LC_MANUFACTURING;
    end else begin
      logic [FAIL_SUM_WIDTH-1:0] total;
      logic [SLOT_WIDTH-1:0] slot;
      logic open;
      lifecycle_e advanced;
      total = '0;
      slot  = SLOT_WIDTH'(CFG.ATTEMPT_SLOTS);
      open  = 1'b0;
      for (int unsigned word = 0; word < LOG_WORDS; word++) begin
        total = total + FAIL_SUM_WIDTH'(word_fails_q[word]);
        if (!open && word_open_q[word]) begin
          slot = SLOT_WIDTH'(word * SLOTS_PER_WORD) | SLOT_WIDTH'(word_first_q[word]);
          open = 1'b1;
        end
      end
      next_slot_q <= slot;
      full_q      <= !(|word_open_q);
      if (total >= FAIL_SUM_WIDTH'(CFG.LIFETIME_FAIL_LIMIT)) begin
        lifetime_fails_q <= FAIL_WIDTH'(CFG.LIFETIME_FAIL_LIMIT);
      end else begin
        lifetime_fails_q <= FAIL_WIDTH'(total);
      end
      advanced = advance_q[2] ? LC_RETURNED :
                 advance_q[1] ? LC_FIELD :
                 advance_q[0] ? LC_PERSONALIZED : LC_MANUFACTURING;
      lifecycle_q <= (advanced > base_lifecycle_q) ? advanced : base_lifecycle_q;
    end
  end

  // done once every word is in and the summaries have settled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
      done_q   <= 1'b0;
    end else begin
      settle_q <= {
        settle_q[SETTLE_CYCLES-2:0],
        (pop_q.phase == LOAD_DONE) && (verdicts_q == RECORD_WIDTH'(NUM_DECODES))
      };
      if (settle_q[SETTLE_CYCLES-1]) begin
        done_q <= 1'b1;
      end
    end
  end

  // repair slots, decoded after the key records
  bfs_repair_slots #(
      .CFG(CFG)
  ) u_repair_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .word_valid_i    (pop && pop_q.phase == LOAD_REPAIR),
      .word_slot_i     (pop_q.slot),
      .word_index_i    (pop_q.word),
      .word_i          (head.rdata),
      .error_valid_i   (boot_error_valid && error_tag.index >= RECORD_WIDTH'(NUM_RECORDS)),
      .error_slot_i    (REPAIR_SLOT_WIDTH'(error_tag.index - RECORD_WIDTH'(NUM_RECORDS))),
      .error_group_i   (error_group),
      .error_i         (errors),
      .verdict_valid_i (boot_verdict_valid && verdict_tag.index >= RECORD_WIDTH'(NUM_RECORDS)),
      .verdict_slot_i  (REPAIR_SLOT_WIDTH'(verdict_tag.index - RECORD_WIDTH'(NUM_RECORDS))),
      .verdict_failed_i(verdict_failed),
      .busy_o          (repair_busy),
      .finish_i        (settle_q[SETTLE_CYCLES-1] && !done_q),
      .program_valid_i (program_valid_i),
      .program_error_i (program_error_i),
      .program_addr_i  (program_addr_i),
      .program_wdata_i (program_wdata_i),
      .slot_state_o    (slot_state_o),
      .boot_valid_o    (boot_valid_o),
      .boot_entries_o  (boot_entries_o),
      .boot_none_o     (boot_none_o),
      .repair_fault_o  (repair_fault_o),
      .boot_slot_o     (boot_slot_o)
  );

  assign status_o.done = done_q;
  assign status_o.error = record_error_q || otp_error_q;
  assign status_o.device_id = device_id_q;
  assign status_o.lifecycle = lifecycle_q;
  assign test_key_o = key_q[0];
  assign scan_key_o = key_q[1];
  assign log_next_slot_o = next_slot_q;
  assign log_lifetime_fails_o = lifetime_fails_q;
  assign log_full_o = full_q;
  assign lock_permanent_o = lock_q;
  assign puf_sealed_o = puf_sealed_q;

  // PUF record results, data groups only, zero outside their own cycles
  assign puf_fix_valid_o = error_valid && error_tag.puf && error_group < GROUP_WIDTH'(DATA_GROUPS);
  assign puf_fix_group_o = puf_fix_valid_o ? error_group : '0;
  assign puf_fix_o = puf_fix_valid_o ? errors : '0;
  assign puf_verdict_valid_o = verdict_valid && verdict_tag.puf;
  assign puf_verdict_failed_o = puf_verdict_valid_o && verdict_failed;
  assign puf_verdict_corrected_o = puf_verdict_valid_o ? PUF_CORRECTED_WIDTH'(verdict_corrected) : '0;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (LOG_WORDS * SLOTS_PER_WORD == CFG.ATTEMPT_SLOTS && LOG_WORDS <= 4)
    else $fatal(1, "the attempt log must fill at most four otp words");
    assert (CFG.LIFETIME_FAIL_LIMIT < 32)
    else $fatal(1, "lifetime failures must fit five bits");
    assert (PUF_SLOTS <= REPAIR_SLOTS && PUF_SLOT_INDEX_WIDTH <= REPAIR_SLOT_WIDTH)
    else $fatal(1, "the load cursor counts the PUF slots in its slot field");
    assert (RECORD_DATA_BYTES % RS_CHIEN_POSITIONS == 0)
    else $fatal(1, "the data bytes must fill whole correction groups");
    assert (DEGREE_WIDTH <= PUF_CORRECTED_WIDTH)
    else $fatal(1, "the corrected byte count must hold RS_T");
  end

  buffer_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_flight_q + buffer_count_q <= COUNT_WIDTH'(BUFFER_DEPTH))
  else $error("response buffer overbooked");

  otp_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) otp_rsp_valid_i |-> in_flight_q != '0)
  else $error("otp response without a read");

  otp_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   otp_req_valid_o && !otp_req_ready_i |=> otp_req_valid_o && $stable(
      otp_req_o
  ))
  else $error("otp request changed before it was accepted");

  verdict_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   boot_verdict_valid |-> verdicts_q < RECORD_WIDTH'(NUM_DECODES))
  else $error("more record verdicts than records");

  done_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |=> done_q);

  // PUF record from its last byte to its verdict
  logic puf_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      puf_open_q <= 1'b0;
    end else if (puf_byte_valid_i && byte_last) begin
      puf_open_q <= 1'b1;
    end else if (puf_verdict_valid_o) begin
      puf_open_q <= 1'b0;
    end
  end

  puf_byte_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(puf_byte_valid_i));

  puf_byte_value_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) puf_byte_valid_i |-> !$isunknown(
      puf_byte_i
  ));

  puf_byte_after_load_a :
  assert property (@(posedge clk) disable iff (!rst_n) puf_byte_valid_i |-> done_q && !serial_valid_q)
  else $error("PUF byte before the load ended");

  puf_record_after_verdict_a :
  assert property (@(posedge clk) disable iff (!rst_n) puf_byte_valid_i |-> !puf_open_q)
  else $error("PUF byte before the verdict of the last record");

  puf_fix_in_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) puf_fix_valid_o |-> puf_open_q);

  puf_verdict_in_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) puf_verdict_valid_o |-> puf_open_q);

  puf_sealed_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |=> $stable(puf_sealed_q));

  // no PUF record reaches the key records or the repair slots
  logic [2*KEY_WIDTH+DEVICE_ID_WIDTH+LIFECYCLE_WIDTH+RECORD_WIDTH:0] boot_state;
  assign boot_state = {
    test_key_o, scan_key_o, device_id_q, base_lifecycle_q, verdicts_q, record_error_q
  };

  boot_state_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |=> $stable(boot_state));

  // PUF verdicts
  cp_puf_corrected_none :
  cover property (@(posedge clk) disable iff (!rst_n)
      puf_verdict_valid_o && !puf_verdict_failed_o && puf_verdict_corrected_o == '0);
  cp_puf_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      puf_verdict_valid_o && !puf_verdict_failed_o && puf_verdict_corrected_o != '0
      && puf_verdict_corrected_o != PUF_CORRECTED_WIDTH'(CFG.RS_T));
  cp_puf_corrected_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      puf_verdict_valid_o && !puf_verdict_failed_o
      && puf_verdict_corrected_o == PUF_CORRECTED_WIDTH'(CFG.RS_T));

  cp_puf_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) puf_verdict_valid_o && puf_verdict_failed_o);

  cp_puf_sealed_both :
  cover property (@(posedge clk) disable iff (!rst_n) done_q && &puf_sealed_q);

  // effective lifecycle when the load completes
  logic boot_done;
  assign boot_done = settle_q[SETTLE_CYCLES-1] && !done_q;

  cp_boot_manufacturing :
  cover property (@(posedge clk) disable iff (!rst_n) boot_done && lifecycle_q == LC_MANUFACTURING);
  cp_boot_personalized :
  cover property (@(posedge clk) disable iff (!rst_n) boot_done && lifecycle_q == LC_PERSONALIZED);
  cp_boot_field :
  cover property (@(posedge clk) disable iff (!rst_n) boot_done && lifecycle_q == LC_FIELD);
  cp_boot_returned :
  cover property (@(posedge clk) disable iff (!rst_n) boot_done && lifecycle_q == LC_RETURNED);
`endif

endmodule
