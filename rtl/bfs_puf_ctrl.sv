module bfs_puf_ctrl #(
    parameter bfs_pkg::cfg_t CFG        = bfs_pkg::CFG_DEFAULT,
    parameter type           puf_req_t  = bfs_pkg::puf_req_t,
    parameter type           puf_rsp_t  = bfs_pkg::puf_rsp_t,
    parameter type           otp_req_t  = bfs_pkg::otp_req_t,
    parameter type           otp_rsp_t  = bfs_pkg::otp_rsp_t,
    parameter type           cmac_req_t = bfs_pkg::cmac_req_t,
    parameter type           cmac_rsp_t = bfs_pkg::cmac_rsp_t,
    parameter type           ctrl_t     = bfs_pkg::scan_ctrl_t
) (
    input logic clk,
    input logic rst_n,
    output logic puf_req_valid_o,
    input logic puf_req_ready_i,
    output puf_req_t puf_req_o,
    input logic puf_rsp_valid_i,
    input puf_rsp_t puf_rsp_i,
    output logic otp_req_valid_o,
    input logic otp_req_ready_i,
    output otp_req_t otp_req_o,
    input logic otp_rsp_valid_i,
    input otp_rsp_t otp_rsp_i,
    input logic keystore_done_i,
    input logic [bfs_pkg::PUF_SLOTS-1:0] sealed_i,
    input bfs_pkg::lifecycle_e lifecycle_i,
    output logic decode_valid_o,
    output logic [bfs_pkg::GF_WIDTH-1:0] decode_byte_o,
    input logic fix_valid_i,
    input logic [$clog2(bfs_pkg::record_bytes(CFG)/bfs_pkg::RS_CHIEN_POSITIONS+1)-1:0] fix_group_i,
    input logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] fix_i,
    input logic verdict_valid_i,
    input logic verdict_failed_i,
    input logic [bfs_pkg::PUF_CORRECTED_WIDTH-1:0] verdict_corrected_i,
    output logic encode_start_o,
    output logic encode_valid_o,
    output logic [bfs_pkg::GF_WIDTH-1:0] encode_byte_o,
    output logic encode_clear_o,
    input logic encode_done_i,
    input logic [2*CFG.RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] encode_parity_i,
    input logic entropy_valid_i,
    output logic entropy_ready_o,
    input logic [bfs_pkg::ENTROPY_WIDTH-1:0] entropy_data_i,
    output logic cmac_req_valid_o,
    input logic cmac_req_ready_i,
    output cmac_req_t cmac_req_o,
    input logic cmac_rsp_valid_i,
    input cmac_rsp_t cmac_rsp_i,
    output logic [bfs_pkg::PUF_SECRET_WIDTH-1:0] secret_o,
    output logic [bfs_pkg::KEY_WIDTH-1:0] aes_key_o,
    input ctrl_t scan_ctrl_i,
    output logic done_o,
    input logic key_allowed_i,
    output logic [bfs_pkg::KEY_WIDTH-1:0] device_key_o,
    output logic device_key_valid_o,
    output logic boot_done_o,
    output bfs_pkg::puf_status_t status_o,
    output logic fault_o,
    output logic key_loaded_o,
    output logic enrolling_o,
    output logic entropy_alarm_o
);

  import bfs_pkg::*;

  localparam int unsigned RECORD_BYTES = record_bytes(CFG);
  localparam int unsigned RECORD_WORDS = record_words(CFG);
  localparam int unsigned PADDED_BYTES = 4 * RECORD_WORDS;
  localparam int unsigned PARITY_BYTES = 2 * CFG.RS_T;
  localparam int unsigned SECRET_BYTES = PUF_SECRET_WIDTH / GF_WIDTH;
  localparam int unsigned GROUPS = RECORD_BYTES / RS_CHIEN_POSITIONS + 1;
  localparam int unsigned GROUP_WIDTH = unsigned'($clog2(GROUPS));
  localparam int unsigned BYTE_COUNT_WIDTH = unsigned'($clog2(RECORD_BYTES));
  localparam int unsigned ENCODE_COUNT_WIDTH = unsigned'($clog2(RECORD_DATA_BYTES + 1));
  localparam int unsigned DRAW_INDEX_WIDTH = unsigned'($clog2(PUF_SECRET_WORDS));
  localparam int unsigned CHECK_WIDTH = unsigned'($clog2(PUF_CHECK_WORDS));
  localparam int unsigned SLOT_WIDTH = PUF_SLOT_INDEX_WIDTH;
  localparam int unsigned MARGIN = CFG.RS_T / 2;

  typedef enum logic [3:0] {
    ST_BOOT_WAIT   = 4'd0,
    ST_IDLE        = 4'd1,
    ST_SCAN        = 4'd2,
    ST_DRAW        = 4'd3,
    ST_ENCODE      = 4'd4,
    ST_HELPER      = 4'd5,
    ST_KEY         = 4'd6,
    ST_CHECK       = 4'd7,
    ST_CHECK_WRITE = 4'd8,
    ST_READ        = 4'd9,
    ST_COMPARE     = 4'd10,
    ST_SEAL        = 4'd11,
    ST_DRAIN       = 4'd12
  } state_e;

  state_e                                                       state_q;
  state_e                                                       state_d;
  logic                                                         session_active;
  logic                                                         armed_q;
  logic                                                         enrolling_q;
  logic                                                         boot_q;
  logic                                                         rebuild_q;
  logic                                                         start_session;
  logic                                                         abort;
  logic                                                         finish;
  enroll_status_e                                               finish_status;
  logic                                                         boot_finish;
  puf_outcome_e                                                 boot_outcome;
  logic                                                         load_key;
  logic                                                         clear;
  logic           [         SLOT_WIDTH-1:0]                     slot_q;
  logic           [         SLOT_WIDTH-1:0]                     slot_d;
  slot_state_e    [          PUF_SLOTS-1:0]                     slots_q;
  logic                                                         any_sealed;
  logic                                                         seal_issued_q;

  // reader
  logic                                                         scan_start;
  logic                                                         helper_start;
  logic                                                         check_start;
  logic                                                         read_start;
  logic                                                         seal_start;
  logic                                                         reader_busy;
  logic                                                         reader_otp_error;
  logic                                                         reader_mismatch;
  logic                                                         reader_nonzero;
  logic                                                         reader_done;
  logic                                                         vote_valid;
  logic                                                         vote_last_copy;
  logic                                                         vote_last_word;
  logic           [     PUF_DATA_WIDTH-1:0]                     vote_puf;
  logic           [     PUF_DATA_WIDTH-1:0]                     vote_offset;
  logic           [     PUF_DATA_WIDTH-1:0]                     helper;
  logic                                                         check_valid;
  logic           [        CHECK_WIDTH-1:0]                     check_index;
  logic           [     OTP_DATA_WIDTH-1:0]                     check_word;
  logic                                                         program_issued;
  logic                                                         seal_issued;
  logic                                                         slot_sealed;
  logic           [       RECORD_WORDS-1:0][OTP_DATA_WIDTH-1:0] code_words;
  logic           [       PADDED_BYTES-1:0][      GF_WIDTH-1:0] code_bytes;

  // secret, parity, derived key and key check values
  logic           [   PUF_SECRET_WIDTH-1:0]                     secret_q;
  logic           [       PARITY_BYTES-1:0][      GF_WIDTH-1:0] parity_q;
  logic           [          KEY_WIDTH-1:0]                     derived_key_q;
  logic           [          KEY_WIDTH-1:0]                     check_q;
  logic           [          KEY_WIDTH-1:0]                     stored_check_q;
  logic           [          KEY_WIDTH-1:0]                     key_q;
  logic                                                         key_loaded_q;
  logic                                                         key_open;
  logic           [          KEY_WIDTH-1:0]                     device_key_q;
  logic                                                         device_key_valid_q;
  logic                                                         secret_enable_q;
  logic                                                         check_enable_q;
  logic                                                         check_differs;

  // entropy draw
  logic                                                         entropy_take;
  logic           [   DRAW_INDEX_WIDTH-1:0]                     draw_index;
  logic                                                         draw_last;
  logic                                                         draw_failed;
  logic                                                         draw_failed_q;

  // encoder feed
  logic                                                         encode_start_q;
  logic                                                         encode_valid_q;
  logic           [           GF_WIDTH-1:0]                     encode_byte_q;
  logic                                                         encode_clear_q;
  logic           [ ENCODE_COUNT_WIDTH-1:0]                     encode_count_q;

  // decoder feed
  logic                                                         voter_clear;
  logic                                                         voted_valid;
  logic           [           GF_WIDTH-1:0]                     voted_byte;
  logic                                                         cut;
  logic                                                         cut_q;
  logic           [   BYTE_COUNT_WIDTH-1:0]                     decode_count_q;
  logic                                                         decode_open_q;
  logic                                                         decode_idle;
  logic                                                         decode_valid;
  logic                                                         verdict_seen_q;
  logic                                                         verdict_failed_q;
  logic           [PUF_CORRECTED_WIDTH-1:0]                     run_corrected_q;
  logic           [PUF_CORRECTED_WIDTH-1:0]                     corrected_q;

  // cmac requests
  logic                                                         cmac_valid_q;
  cmac_msg_e                                                    cmac_msg_q;
  logic                                                         cmac_wait_q;
  logic                                                         cmac_accept;
  logic                                                         cmac_idle;
  logic                                                         cmac_offer;
  cmac_msg_e                                                    cmac_offer_msg;

  // status
  puf_outcome_e                                                 outcome_q;
  logic                                                         fault_q;
  enroll_status_e                                               enroll_status_q;
  logic                                                         boot_done_q;
  logic                                                         done_q;

  // sessions live while the transition runs mode 6; stop or a fall of run is an abort
  assign session_active = scan_ctrl_i.run && !scan_ctrl_i.stop && scan_ctrl_i.mode == MODE_ENROLL;
  assign start_session = state_q == ST_IDLE && session_active && armed_q;
  assign abort = enrolling_q && !session_active;

  always_comb begin
    any_sealed = |sealed_i;
    for (int unsigned s = 0; s < PUF_SLOTS; s++) begin
      if (slots_q[s] == SLOT_SEALED) any_sealed = 1'b1;
    end
  end

  // record bytes of s and its parity, packed as a key record
  always_comb begin
    code_bytes = '0;
    for (int unsigned b = 0; b < SECRET_BYTES; b++) begin
      code_bytes[b] = secret_q[PUF_SECRET_WIDTH-1-GF_WIDTH*b-:GF_WIDTH];
    end
    for (int unsigned b = 0; b < PARITY_BYTES; b++) begin
      code_bytes[SECRET_BYTES+b] = parity_q[b];
    end
    for (int unsigned w = 0; w < RECORD_WORDS; w++) begin
      code_words[w] = {code_bytes[4*w], code_bytes[4*w+1], code_bytes[4*w+2], code_bytes[4*w+3]};
    end
  end

  assign check_differs = |(check_q ^ stored_check_q);
  assign cmac_accept = cmac_valid_q && cmac_req_ready_i;
  assign cmac_idle = !cmac_valid_q && !cmac_wait_q;
  assign decode_idle = !decode_open_q && decode_count_q == '0;
  assign reader_done = !reader_busy;
  assign cut = (abort && !cut_q) || (state_q == ST_READ && reader_otp_error && !cut_q);

  // sequence
  always_comb begin
    state_d        = state_q;
    slot_d         = slot_q;
    scan_start     = 1'b0;
    helper_start   = 1'b0;
    check_start    = 1'b0;
    read_start     = 1'b0;
    seal_start     = 1'b0;
    finish         = 1'b0;
    finish_status  = ENROLL_NONE;
    boot_finish    = 1'b0;
    boot_outcome   = PUF_PENDING;
    load_key       = 1'b0;
    cmac_offer     = 1'b0;
    cmac_offer_msg = CMAC_MSG_DEVICE_KEY;
    if (abort) begin
      state_d = ST_DRAIN;
    end else begin
      case (state_q)
        ST_BOOT_WAIT: begin
          if (keystore_done_i) begin
            boot_finish = 1'b1;
            state_d     = ST_IDLE;
            if (lifecycle_i == LC_RETURNED) begin
              boot_outcome = PUF_RETURNED;
            end else if (sealed_i == '0) begin
              boot_outcome = PUF_NOT_ENROLLED;
            end else if (&sealed_i) begin
              boot_outcome = PUF_TWO_SEALED;
            end else begin
              boot_finish = 1'b0;
              slot_d      = sealed_i[1];
              read_start  = 1'b1;
              state_d     = ST_READ;
            end
          end
        end
        ST_IDLE: begin
          if (start_session) begin
            finish = 1'b1;
            if (lifecycle_i != LC_MANUFACTURING) finish_status = ENROLL_REFUSED;
            else if (seal_issued_q) finish_status = ENROLL_SEAL_ISSUED;
            else if (any_sealed) finish_status = ENROLL_ALREADY;
            else if (slots_q[0] == SLOT_TORN && slots_q[1] == SLOT_TORN) begin
              finish_status = ENROLL_NO_SLOT;
            end else begin
              finish     = 1'b0;
              slot_d     = slots_q[0] == SLOT_TORN;
              scan_start = 1'b1;
              state_d    = ST_SCAN;
            end
          end
        end
        ST_SCAN: begin
          if (reader_done) begin
            if (reader_otp_error) begin
              finish        = 1'b1;
              finish_status = ENROLL_OTP_ERROR;
            end else if (!reader_nonzero) begin
              state_d = ST_DRAW;
            end else if (slot_q == '0 && slots_q[1] != SLOT_TORN) begin
              slot_d     = SLOT_WIDTH'(1);
              scan_start = 1'b1;
            end else begin
              finish        = 1'b1;
              finish_status = ENROLL_NO_SLOT;
            end
          end
        end
        ST_DRAW: begin
          if (draw_failed_q) begin
            finish        = 1'b1;
            finish_status = ENROLL_ENTROPY;
          end else if (draw_last) begin
            state_d = ST_ENCODE;
          end
        end
        ST_ENCODE: begin
          if (encode_done_i) begin
            helper_start = 1'b1;
            state_d      = ST_HELPER;
          end
        end
        ST_HELPER: begin
          if (reader_done) begin
            if (reader_otp_error || reader_mismatch) begin
              finish        = 1'b1;
              finish_status = reader_otp_error ? ENROLL_OTP_ERROR : ENROLL_MISMATCH;
            end else begin
              cmac_offer = 1'b1;
              state_d    = ST_KEY;
            end
          end
        end
        ST_KEY: begin
          if (cmac_rsp_valid_i && cmac_wait_q) begin
            cmac_offer     = 1'b1;
            cmac_offer_msg = CMAC_MSG_KEY_CHECK;
            state_d        = ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (cmac_rsp_valid_i && cmac_wait_q) begin
            if (rebuild_q) begin
              state_d = ST_COMPARE;
            end else begin
              check_start = 1'b1;
              state_d     = ST_CHECK_WRITE;
            end
          end
        end
        ST_CHECK_WRITE: begin
          if (reader_done) begin
            if (reader_otp_error || reader_mismatch) begin
              finish        = 1'b1;
              finish_status = reader_otp_error ? ENROLL_OTP_ERROR : ENROLL_MISMATCH;
            end else begin
              read_start = 1'b1;
              state_d    = ST_READ;
            end
          end
        end
        // the record reaches its verdict also when the reads were cut short
        ST_READ: begin
          if (reader_done && decode_idle && (verdict_seen_q || cut_q)) begin
            if (reader_otp_error || verdict_failed_q || !verdict_seen_q) begin
              finish        = !boot_q;
              finish_status = reader_otp_error ? ENROLL_OTP_ERROR : ENROLL_UNSTABLE;
              boot_finish   = boot_q;
              boot_outcome  = reader_otp_error ? PUF_OTP_ERROR : PUF_UNCORRECTABLE;
            end else begin
              cmac_offer = 1'b1;
              state_d    = ST_KEY;
            end
          end
        end
        // one cycle whatever the values
        ST_COMPARE: begin
          if (boot_q) begin
            boot_finish  = 1'b1;
            boot_outcome = check_differs ? PUF_CHECK_MISMATCH : PUF_KEY_LOADED;
            load_key     = !check_differs;
          end else if (check_differs || run_corrected_q > PUF_CORRECTED_WIDTH'(MARGIN)) begin
            finish        = 1'b1;
            finish_status = ENROLL_UNSTABLE;
          end else if (lifecycle_i != LC_MANUFACTURING) begin
            finish        = 1'b1;
            finish_status = ENROLL_REFUSED;
          end else begin
            seal_start = 1'b1;
            state_d    = ST_SEAL;
          end
        end
        ST_SEAL: begin
          if (reader_done) begin
            finish = 1'b1;
            if (reader_otp_error) begin
              finish_status = ENROLL_OTP_ERROR;
            end else if (reader_mismatch) begin
              finish_status = ENROLL_MISMATCH;
            end else begin
              finish_status = ENROLL_DONE;
              load_key      = 1'b1;
            end
          end
        end
        ST_DRAIN: begin
          if (reader_done && decode_idle && cmac_idle) state_d = ST_IDLE;
        end
        // state_q is reset to a listed state and only loaded with listed states
        // verilator coverage_off
        default: state_d = ST_IDLE;
        // verilator coverage_on
      endcase
      if (finish || boot_finish) state_d = ST_IDLE;
    end
  end

  assign clear = finish || boot_finish || abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_BOOT_WAIT;
      slot_q      <= '0;
      armed_q     <= 1'b0;
      enrolling_q <= 1'b0;
      boot_q      <= 1'b0;
      rebuild_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      slot_q  <= slot_d;
      if (!session_active) armed_q <= 1'b1;
      else if (start_session) armed_q <= 1'b0;
      if (start_session && !finish) enrolling_q <= 1'b1;
      else if (finish || abort) enrolling_q <= 1'b0;
      if (state_q == ST_BOOT_WAIT) boot_q <= read_start;
      else if (boot_finish) boot_q <= 1'b0;
      if (read_start) rebuild_q <= 1'b1;
      else if (clear) rebuild_q <= 1'b0;
    end
  end

  bfs_puf_reader #(
      .CFG      (CFG),
      .puf_req_t(puf_req_t),
      .puf_rsp_t(puf_rsp_t),
      .otp_req_t(otp_req_t),
      .otp_rsp_t(otp_rsp_t)
  ) u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .scan_start_i    (scan_start),
      .helper_start_i  (helper_start),
      .check_start_i   (check_start),
      .read_start_i    (read_start),
      .seal_start_i    (seal_start),
      .slot_i          (slot_d),
      .stop_i          (abort || state_q == ST_DRAIN),
      .code_i          (code_words),
      .check_i         (check_q),
      .busy_o          (reader_busy),
      .otp_error_o     (reader_otp_error),
      .mismatch_o      (reader_mismatch),
      .nonzero_o       (reader_nonzero),
      .vote_valid_o    (vote_valid),
      .vote_last_copy_o(vote_last_copy),
      .vote_last_word_o(vote_last_word),
      .vote_puf_o      (vote_puf),
      .vote_offset_o   (vote_offset),
      .helper_i        (helper),
      .check_valid_o   (check_valid),
      .check_index_o   (check_index),
      .check_word_o    (check_word),
      .program_issued_o(program_issued),
      .seal_issued_o   (seal_issued),
      .sealed_o        (slot_sealed),
      .puf_req_valid_o (puf_req_valid_o),
      .puf_req_ready_i (puf_req_ready_i),
      .puf_req_o       (puf_req_o),
      .puf_rsp_valid_i (puf_rsp_valid_i),
      .puf_rsp_i       (puf_rsp_i),
      .otp_req_valid_o (otp_req_valid_o),
      .otp_req_ready_i (otp_req_ready_i),
      .otp_req_o       (otp_req_o),
      .otp_rsp_valid_i (otp_rsp_valid_i),
      .otp_rsp_i       (otp_rsp_i)
  );

  // A draw failure does not clear the voter, which holds nothing during a draw. The failure
  // arrives late from the entropy port, and the clear fans out to every vote count.
  assign voter_clear = cut || (clear && state_q != ST_DRAW);

  bfs_puf_voter #(
      .CFG(CFG)
  ) u_voter (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (voter_clear),
      .vote_valid_i(vote_valid),
      .last_copy_i (vote_last_copy),
      .last_word_i (vote_last_word),
      .puf_i       (vote_puf),
      .offset_i    (vote_offset),
      .helper_o    (helper),
      .byte_valid_o(voted_valid),
      .byte_o      (voted_byte)
  );

  // slot states follow every issued program, whatever its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q       <= {PUF_SLOTS{SLOT_BLANK}};
      seal_issued_q <= 1'b0;
    end else begin
      if (state_q == ST_BOOT_WAIT && keystore_done_i) begin
        for (int unsigned s = 0; s < PUF_SLOTS; s++) begin
          slots_q[s] <= sealed_i[s] ? SLOT_SEALED : SLOT_BLANK;
        end
      end
      if (state_q == ST_SCAN && reader_done && reader_nonzero && !reader_otp_error) begin
        slots_q[slot_q] <= SLOT_TORN;
      end
      if (program_issued && slots_q[slot_q] != SLOT_SEALED) slots_q[slot_q] <= SLOT_TORN;
      if (slot_sealed) slots_q[slot_q] <= SLOT_SEALED;
      if (seal_issued) seal_issued_q <= 1'b1;
    end
  end

  // A draw failure ends the enrollment a cycle later. It arrives late from the entropy port, and
  // the finish clears every wide register of the controller.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) draw_failed_q <= 1'b0;
    else draw_failed_q <= state_q == ST_DRAW && draw_failed && !abort;
  end

  // entropy words, repetition test within one draw
  bfs_entropy_draw #(
      .WORDS   (PUF_SECRET_WORDS),
      .PER_DRAW(1'b1)
  ) u_entropy (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_i      (state_d == ST_DRAW && !draw_failed),
      .draw_i         (state_q == ST_DRAW),
      .cancel_i       (abort),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_data_i (entropy_data_i),
      .take_o         (entropy_take),
      .index_o        (draw_index),
      .last_o         (draw_last),
      .failed_o       (draw_failed),
      .alarm_o        (entropy_alarm_o)
  );

  // secret: entropy words while enrolling, then the voted data bytes with their corrections
  assign decode_valid = cut_q ? decode_count_q != '0 : voted_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      secret_q <= '0;
    end else if (clear || read_start) begin
      secret_q <= '0;
    end else if (state_q == ST_DRAW && entropy_take) begin
      // every take is written to its word, so the repeat compare sets no wide enable
      for (int unsigned word = 0; word < PUF_SECRET_WORDS; word++) begin
        if (draw_index == DRAW_INDEX_WIDTH'(word)) begin
          secret_q[PUF_SECRET_WIDTH-1-ENTROPY_WIDTH*word-:ENTROPY_WIDTH] <= entropy_data_i;
        end
      end
    end else if (state_q == ST_ENCODE && encode_count_q != ENCODE_COUNT_WIDTH'(RECORD_DATA_BYTES)) begin
      secret_q <= {secret_q[PUF_SECRET_WIDTH-GF_WIDTH-1:0], secret_q[PUF_SECRET_WIDTH-1-:GF_WIDTH]};
    end else if (!cut_q && decode_valid && decode_count_q < BYTE_COUNT_WIDTH'(RECORD_DATA_BYTES)) begin
      secret_q <= {secret_q[PUF_SECRET_WIDTH-GF_WIDTH-1:0], voted_byte};
    end else if (!cut_q && fix_valid_i && state_q == ST_READ) begin
      for (int unsigned b = 0; b < SECRET_BYTES; b++) begin
        if (fix_group_i == GROUP_WIDTH'(b / RS_CHIEN_POSITIONS)) begin
          secret_q[PUF_SECRET_WIDTH-1-GF_WIDTH*b-:GF_WIDTH] <=
              secret_q[PUF_SECRET_WIDTH-1-GF_WIDTH*b-:GF_WIDTH] ^ fix_i[b%RS_CHIEN_POSITIONS];
        end
      end
    end
  end

  // encoder feed: a start alone, then the 32 data bytes; s turns once around
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encode_start_q <= 1'b0;
      encode_valid_q <= 1'b0;
      encode_byte_q  <= '0;
      encode_clear_q <= 1'b0;
      encode_count_q <= '0;
      parity_q       <= '0;
    end else begin
      encode_start_q <= state_q == ST_DRAW && state_d == ST_ENCODE;
      encode_valid_q <= 1'b0;
      encode_byte_q  <= '0;
      encode_clear_q <= clear || (state_q == ST_ENCODE && encode_done_i);
      if (state_q != ST_ENCODE || clear) begin
        encode_count_q <= '0;
      end else if (encode_count_q != ENCODE_COUNT_WIDTH'(RECORD_DATA_BYTES)) begin
        encode_valid_q <= 1'b1;
        encode_byte_q  <= secret_q[PUF_SECRET_WIDTH-1-:GF_WIDTH];
        encode_count_q <= encode_count_q + 1'b1;
      end
      if (clear) parity_q <= '0;
      else if (state_q == ST_ENCODE && encode_done_i) parity_q <= encode_parity_i;
    end
  end

  // decoder feed: once cut short, the record is completed with zero bytes for its verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q            <= 1'b0;
      decode_count_q   <= '0;
      decode_open_q    <= 1'b0;
      verdict_seen_q   <= 1'b0;
      verdict_failed_q <= 1'b0;
      run_corrected_q  <= '0;
      corrected_q      <= '0;
    end else begin
      if (cut) cut_q <= 1'b1;
      else if (state_d == ST_IDLE) cut_q <= 1'b0;
      if (decode_valid) begin
        decode_count_q <= decode_count_q == BYTE_COUNT_WIDTH'(RECORD_BYTES - 1) ? '0 :
            decode_count_q + 1'b1;
      end
      if (decode_valid) decode_open_q <= 1'b1;
      else if (verdict_valid_i) decode_open_q <= 1'b0;
      if (read_start || clear) begin
        verdict_seen_q   <= 1'b0;
        verdict_failed_q <= 1'b0;
        run_corrected_q  <= '0;
      end else if (verdict_valid_i && !cut_q) begin
        verdict_seen_q   <= 1'b1;
        verdict_failed_q <= verdict_failed_i;
        run_corrected_q  <= verdict_corrected_i;
      end
      if (verdict_valid_i && !cut_q && !verdict_failed_i) corrected_q <= verdict_corrected_i;
    end
  end

  assign decode_valid_o = decode_valid;
  assign decode_byte_o  = cut_q ? '0 : voted_byte;

  // cmac requests: the conditioning of s, then the key check under K'
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmac_valid_q    <= 1'b0;
      cmac_msg_q      <= CMAC_MSG_DEVICE_KEY;
      cmac_wait_q     <= 1'b0;
      secret_enable_q <= 1'b0;
      check_enable_q  <= 1'b0;
      derived_key_q   <= '0;
      check_q         <= '0;
    end else begin
      if (cmac_offer) begin
        cmac_valid_q <= 1'b1;
        cmac_msg_q   <= cmac_offer_msg;
      end else if (cmac_accept) begin
        cmac_valid_q <= 1'b0;
      end
      if (cmac_accept) cmac_wait_q <= 1'b1;
      else if (cmac_rsp_valid_i) cmac_wait_q <= 1'b0;
      secret_enable_q <= state_d == ST_KEY;
      check_enable_q  <= state_d == ST_CHECK;
      if (clear) begin
        derived_key_q <= '0;
        check_q       <= '0;
      end else if (cmac_rsp_valid_i && cmac_wait_q && state_q == ST_KEY) begin
        derived_key_q <= cmac_rsp_i.tag;
      end else if (cmac_rsp_valid_i && cmac_wait_q && state_q == ST_CHECK) begin
        check_q <= cmac_rsp_i.tag;
      end
    end
  end

  assign cmac_req_valid_o = cmac_valid_q;
  // the secret and the key travel on their own ports, so only the message kind is held
  always_comb begin
    cmac_req_o     = '0;
    cmac_req_o.msg = cmac_msg_q;
  end

  assign secret_o  = secret_enable_q ? secret_q : '0;
  assign aes_key_o = check_enable_q ? derived_key_q : '0;

  // key check value as read from the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_check_q <= '0;
    end else if (clear || read_start) begin
      stored_check_q <= '0;
    end else if (check_valid) begin
      for (int unsigned word = 0; word < PUF_CHECK_WORDS; word++) begin
        if (check_index == CHECK_WIDTH'(word)) begin
          stored_check_q[KEY_WIDTH-1-OTP_DATA_WIDTH*word-:OTP_DATA_WIDTH] <= check_word;
        end
      end
    end
  end

  // device key register, cleared in the cycle after the lifecycle reads returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q        <= '0;
      key_loaded_q <= 1'b0;
    end else if (lifecycle_i == LC_RETURNED) begin
      key_q        <= '0;
      key_loaded_q <= 1'b0;
    end else if (load_key) begin
      key_q        <= derived_key_q;
      key_loaded_q <= 1'b1;
    end
  end

  // key port, registered one cycle behind its conditions
  assign key_open = key_loaded_q && lifecycle_i != LC_RETURNED && key_allowed_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_key_q       <= '0;
      device_key_valid_q <= 1'b0;
    end else begin
      device_key_q       <= key_open ? key_q : '0;
      device_key_valid_q <= key_open;
    end
  end

  assign device_key_o       = device_key_q;
  assign device_key_valid_o = device_key_valid_q;

  // outcome, enrollment status and the end pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_q       <= PUF_PENDING;
      fault_q         <= 1'b0;
      enroll_status_q <= ENROLL_NONE;
      boot_done_q     <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      done_q <= finish;
      if (boot_finish) begin
        boot_done_q <= 1'b1;
        outcome_q   <= boot_outcome;
        if (!(boot_outcome inside {PUF_KEY_LOADED, PUF_NOT_ENROLLED, PUF_RETURNED})) begin
          fault_q <= 1'b1;
        end
      end else if (boot_done_q && lifecycle_i == LC_RETURNED) begin
        outcome_q <= PUF_RETURNED;
      end else if (finish && finish_status == ENROLL_DONE) begin
        outcome_q <= PUF_KEY_LOADED;
      end
      if (abort) enroll_status_q <= ENROLL_ABORTED;
      else if (finish) enroll_status_q <= finish_status;
    end
  end

  always_comb begin
    status_o               = '0;
    status_o.outcome       = outcome_q;
    status_o.fault         = fault_q;
    status_o.enroll_status = enroll_status_q;
    status_o.slots         = slots_q;
    status_o.enrolling     = enrolling_q;
    status_o.seal_issued   = seal_issued_q;
    status_o.corrected     = corrected_q;
    status_o.key_valid     = device_key_valid_o;
  end

  assign done_o       = done_q;
  assign boot_done_o  = boot_done_q;
  assign fault_o      = fault_q;
  assign key_loaded_o = key_loaded_q;
  assign enrolling_o  = enrolling_q;

  // the tag field alone answers each request, and only mode, run and stop start a session
  logic unused_inputs;
  assign unused_inputs  = ^{scan_ctrl_i, cmac_rsp_i};
  assign encode_start_o = encode_start_q;
  assign encode_valid_o = encode_valid_q;
  assign encode_byte_o  = encode_byte_q;
  assign encode_clear_o = encode_clear_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (puf_helper_words(CFG) + PUF_CHECK_WORDS <= PUF_WORDS - 1)
    else $fatal(1, "R x W + 4 must be at most 127");
    assert (CFG.RS_T <= 2 ** PUF_CORRECTED_WIDTH - 1)
    else $fatal(1, "the corrected count must fit its field");
  end

  // the voter is idle through a draw, so a draw failure need not clear it
  voter_idle_in_draw_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_DRAW |-> !vote_valid && u_voter.count_q == '0 && u_voter.left_q == '0 && !voted_valid)
  else $error("voter busy in an entropy draw");

  cmac_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmac_req_valid_o && !cmac_req_ready_i |=> cmac_req_valid_o && $stable(
      cmac_req_o
  ))
  else $error("cmac request changed before it was accepted");

  cmac_one_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmac_valid_q && cmac_wait_q));

  cmac_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmac_rsp_valid_i |-> cmac_wait_q)
  else $error("cmac response without a request");

  program_in_session_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && otp_req_o.write |->
      enrolling_q || $past(
      otp_req_valid_o && !otp_req_ready_i
  ))
  else $error("PUF slot program offered outside an enrollment session");

  key_port_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(key_loaded_q && lifecycle_i != LC_RETURNED && key_allowed_i) |=>
      !device_key_valid_o && device_key_o == '0)
  else $error("device key on the port in the cycle after its conditions failed");

  key_port_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_loaded_q && lifecycle_i != LC_RETURNED && key_allowed_i |=>
      device_key_valid_o && device_key_o == $past(
      key_q
  ))
  else $error("device key missing from the port in the cycle after its conditions held");

  key_cleared_in_returned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lifecycle_i == LC_RETURNED |=> key_q == '0 && !key_loaded_q)
  else $error("device key kept in the returned state");

  secrets_zero_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {ST_IDLE, ST_BOOT_WAIT, ST_DRAIN} |->
      secret_q == '0 && parity_q == '0 && derived_key_q == '0 && check_q == '0
      && secret_o == '0 && aes_key_o == '0)
  else $error("secret state left behind after a reconstruction or enrollment");

  decode_after_load_a :
  assert property (@(posedge clk) disable iff (!rst_n) decode_valid_o |-> keystore_done_i)
  else $error("PUF record byte before the key store load ended");

  verdict_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid_i |-> decode_open_q)
  else $error("decoder verdict without a PUF record");

  key_zero_while_invalid_a :
  assert property (@(posedge clk) disable iff (!rst_n) !device_key_valid_o |-> device_key_o == '0)
  else $error("device key driven while not valid");

  key_stays_cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lifecycle_i == LC_RETURNED |=> key_q == '0 && !key_loaded_q && !device_key_valid_o);

  secrets_only_with_cmac_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmac_valid_q && !cmac_wait_q |-> secret_o == '0 && aes_key_o == '0)
  else $error("secret or key offered without a CMAC request");

  no_session_before_boot_a :
  assert property (@(posedge clk) disable iff (!rst_n) session_active |-> boot_done_q)
  else $error("enrollment session before the boot decision");

  done_not_on_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !finish);

  // enrollment phases, read by the top level's abort cover points
  logic in_scan;
  logic in_draw;
  logic in_helper;
  logic in_key;
  logic in_check;
  logic in_seal;

  assign in_scan = state_q == ST_SCAN;
  assign in_draw = state_q == ST_DRAW;
  assign in_helper = state_q inside {ST_ENCODE, ST_HELPER};
  assign in_key = !rebuild_q && state_q inside {ST_KEY, ST_CHECK, ST_CHECK_WRITE};
  assign in_check = state_q inside {ST_READ, ST_COMPARE}
                 || (rebuild_q && state_q inside {ST_KEY, ST_CHECK});
  assign in_seal = state_q == ST_SEAL;

  cp_boot_key_loaded :
  cover property (@(posedge clk) disable iff (!rst_n)
      boot_finish && boot_outcome == PUF_KEY_LOADED);

  cp_boot_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      boot_finish && boot_outcome == PUF_UNCORRECTABLE);

  cp_boot_check_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      boot_finish && boot_outcome == PUF_CHECK_MISMATCH);

  cp_boot_two_sealed :
  cover property (@(posedge clk) disable iff (!rst_n) boot_finish && boot_outcome == PUF_TWO_SEALED);

  cp_boot_not_enrolled :
  cover property (@(posedge clk) disable iff (!rst_n)
      boot_finish && boot_outcome == PUF_NOT_ENROLLED);

  cp_boot_returned :
  cover property (@(posedge clk) disable iff (!rst_n) boot_finish && boot_outcome == PUF_RETURNED);

  cp_boot_otp_error :
  cover property (@(posedge clk) disable iff (!rst_n) boot_finish && boot_outcome == PUF_OTP_ERROR);

  // seals found by the boot load
  cp_boot_seals_none :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_BOOT_WAIT && keystore_done_i && sealed_i == '0);

  cp_boot_seals_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_BOOT_WAIT && keystore_done_i && $onehot(
      sealed_i
  ));

  cp_boot_seals_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_BOOT_WAIT && keystore_done_i && &sealed_i);

  cp_enroll_done :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_DONE);

  cp_enroll_already :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_ALREADY);

  cp_enroll_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_NO_SLOT);

  cp_enroll_refused :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_REFUSED);

  cp_enroll_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_MISMATCH);

  cp_enroll_otp_error :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_OTP_ERROR);

  cp_enroll_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) abort);

  cp_enroll_unstable :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_UNSTABLE);

  cp_enroll_seal_issued :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish && finish_status == ENROLL_SEAL_ISSUED);

  cp_enroll_entropy :
  cover property (@(posedge clk) disable iff (!rst_n) finish && finish_status == ENROLL_ENTROPY);

  cp_abort_in_helper :
  cover property (@(posedge clk) disable iff (!rst_n) abort && state_q == ST_HELPER);

  cp_abort_in_read :
  cover property (@(posedge clk) disable iff (!rst_n) abort && state_q == ST_READ);

  cp_abort_in_seal :
  cover property (@(posedge clk) disable iff (!rst_n) abort && state_q == ST_SEAL);

  cp_record_padded :
  cover property (@(posedge clk) disable iff (!rst_n) cut_q && decode_valid_o);

  cp_sealed_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) slot_sealed && state_q == ST_DRAIN);
`endif

endmodule
