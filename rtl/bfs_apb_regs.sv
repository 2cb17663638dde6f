module bfs_apb_regs
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type status_t = bfs_pkg::status_t,
    parameter type lbist_status_t = bfs_pkg::lbist_status_t,
    parameter type otp_rsp_t = bfs_pkg::otp_rsp_t,
    parameter type puf_status_t = bfs_pkg::puf_status_t,
    parameter type wrapper_status_t = bfs_pkg::wrapper_status_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // apb
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic            [  APB_ADDR_WIDTH-1:0] paddr_i,
    input  logic            [  APB_DATA_WIDTH-1:0] pwdata_i,
    input  logic            [APB_DATA_WIDTH/8-1:0] pstrb_i,
    // only the secure bit of pprot is decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [                 2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   pready_o,
    output logic            [  APB_DATA_WIDTH-1:0] prdata_o,
    output logic                                   pslverr_o,
    output logic                                   irq_o,
    // status sources
    input  status_t                                status_i,
    input  lbist_status_t                          lbist_status_i,
    input  logic                                   keystore_error_i,
    input  logic                                   otp_error_i,
    input  logic                                   alarm_i,
    input  logic            [  CFG.NUM_CHAINS-1:0] check_vector_i,
    input  puf_status_t                            puf_status_i,
    input  wrapper_status_t                        wrapper_status_i,
    // cpu bank, read in the decode cycle and written one cycle later
    output logic                                   bank_write_valid_o,
    output logic            [  CFG_ADDR_WIDTH-1:0] bank_write_addr_o,
    output logic            [  CFG_DATA_WIDTH-1:0] bank_write_data_o,
    output logic            [CFG_DATA_WIDTH/8-1:0] bank_write_strobe_o,
    input  logic                                   bank_locked_i,
    output logic            [  CFG_ADDR_WIDTH-1:0] bank_read_addr_o,
    input  logic            [  CFG_DATA_WIDTH-1:0] bank_read_data_i,
    // scheduler
    output logic                                   run_o,
    output logic                                   abort_o,
    input  logic                                   run_done_i,
    input  logic                                   run_error_i,
    input  logic                                   abort_done_i,
    input  refusal_e                               run_refusal_i,
    // lifecycle advance through the otp controller
    output logic                                   otp_req_valid_o,
    input  logic                                   otp_req_ready_i,
    output otp_req_t                               otp_req_o,
    input  logic                                   otp_rsp_valid_i,
    // a program returns no data
    /* verilator lint_off UNUSEDSIGNAL */
    input  otp_rsp_t                               otp_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WORD = APB_DATA_WIDTH;
  localparam int unsigned SEEDS = CFG.LBIST_SEEDS;
  localparam int unsigned MASK_WORDS = mask_words(CFG);
  localparam int unsigned CHECK_WORDS = CFG.NUM_CHAINS / WORD;
  localparam int unsigned CHECK_INDEX_WIDTH = $clog2(CHECK_WORDS);
  localparam int unsigned REG_INDEX_WIDTH = 4;
  localparam int unsigned LC_ADVANCE_BITS = 3;
  localparam int unsigned SCALAR_WORDS = 8;
  localparam int unsigned POWER_WORDS = 2;
  localparam int unsigned BANK_RANGES = 7;
  localparam int unsigned RESULT_WORDS = 4;
  localparam int unsigned LOG_WORDS = 2 * MBIST_LOG_ENTRIES;

  // ID: the part name "BFS" in ASCII, then the release as major and minor number
  localparam logic [23:0] ID_PART = 24'h42_46_53;
  localparam logic [3:0] ID_RELEASE_MAJOR = 4'd1;
  localparam logic [3:0] ID_RELEASE_MINOR = 4'd4;
  localparam logic [WORD-1:0] ID_VALUE = {ID_PART, ID_RELEASE_MAJOR, ID_RELEASE_MINOR};

  typedef enum logic [REG_INDEX_WIDTH-1:0] {
    REG_ID = REG_INDEX_WIDTH'(APB_ID >> 2),
    REG_STATUS_LO = REG_INDEX_WIDTH'(APB_STATUS_LO >> 2),
    REG_STATUS_HI = REG_INDEX_WIDTH'(APB_STATUS_HI >> 2),
    REG_COMMAND = REG_INDEX_WIDTH'(APB_COMMAND >> 2),
    REG_IRQ_STATUS = REG_INDEX_WIDTH'(APB_IRQ_STATUS >> 2),
    REG_IRQ_ENABLE = REG_INDEX_WIDTH'(APB_IRQ_ENABLE >> 2),
    REG_RESULT = REG_INDEX_WIDTH'(APB_RESULT >> 2),
    REG_LC_ADVANCE = REG_INDEX_WIDTH'(APB_LC_ADVANCE >> 2),
    REG_FAULT = REG_INDEX_WIDTH'(APB_FAULT >> 2),
    REG_PUF_STATUS = REG_INDEX_WIDTH'(APB_PUF_STATUS >> 2),
    REG_WRAPPER_STATUS = REG_INDEX_WIDTH'(APB_WRAPPER_STATUS >> 2)
  } reg_e;

  // transfer state
  logic ready_q;
  logic error_q;
  logic [WORD-1:0] rdata_q;
  logic decide;

  // decode
  logic secure;
  logic aligned;
  logic in_regs;
  logic in_bank;
  reg_e reg_index;
  logic [CFG_ADDR_WIDTH-1:0] bank_word;
  logic [BANK_RANGES-1:0] bank_hit;
  logic bank_mapped;
  logic bank_check;
  logic bank_wrapper_status;
  logic bank_read_only;
  logic byte0;
  logic [APB_LC_CODE_WIDTH-1:0] lc_code;
  logic lc_refused;
  logic error_d;

  // read select
  logic read_enable;
  logic reg_read;
  logic bank_read;
  logic check_read;
  logic wrapper_read;
  logic config_read;
  logic [WORD-1:0] check_word;
  logic [WORD-1:0] rdata_d;

  // registers
  status_t status_q;
  apb_irq_t irq_status_q, irq_status_d;
  apb_irq_t irq_enable_q, irq_enable_d;
  apb_irq_t irq_set;
  apb_irq_t irq_clear;
  logic irq_q;
  logic alarm_q;
  apb_result_t result;
  apb_fault_t fault;
  apb_command_t command;
  logic byte0_write;

  // lifecycle advance
  logic lc_start;
  logic lc_busy_q;
  logic lc_answered_q;
  logic [APB_LC_CODE_WIDTH-1:0] lc_code_q;
  logic lc_request_q;

  // a setup phase, or an access phase left waiting by a reset, is decoded
  assign decide = psel_i && !(penable_i && ready_q);

  assign secure = !pprot_i[1];
  assign aligned = paddr_i[1:0] == 2'b00;
  assign reg_index = reg_e'(paddr_i[2+:REG_INDEX_WIDTH]);
  assign in_regs = paddr_i[APB_ADDR_WIDTH-1:2+REG_INDEX_WIDTH] == '0 &&
      paddr_i[2+:REG_INDEX_WIDTH] <= REG_INDEX_WIDTH'(REG_WRAPPER_STATUS);
  assign in_bank = paddr_i[APB_ADDR_WIDTH-1:APB_ADDR_WIDTH-2] == 2'b01;
  assign bank_word = paddr_i[2+:CFG_ADDR_WIDTH];
  assign byte0 = pstrb_i[0];
  assign lc_code = pwdata_i[APB_LC_CODE_WIDTH-1:0];

  function automatic logic in_range(logic [CFG_ADDR_WIDTH-1:0] word,
                                    logic [CFG_ADDR_WIDTH-1:0] base, int unsigned count);
    return int'(word) >= int'(base) && int'(word) < int'(base) + int'(count);
  endfunction

  assign bank_check = in_range(bank_word, CFG_CHECK_VECTOR_BASE, CHECK_WORDS);
  assign bank_wrapper_status = bank_word == CFG_WRAPPER_STATUS;
  assign bank_read_only = bank_check || in_range(
      bank_word, CFG_MBIST_RESULT, RESULT_WORDS
  ) || in_range(
      bank_word, CFG_FAIL_LOG_BASE, LOG_WORDS
  ) || bank_word == CFG_PUF_STATUS || bank_wrapper_status || bank_word == CFG_LBIST_CORES;
  assign bank_hit = {
    in_range(bank_word, CFG_MODE, SCALAR_WORDS),
    in_range(bank_word, CFG_ELEMENT_BASE, MBIST_ELEMENTS),
    in_range(bank_word, CFG_SEED_BASE, 2 * SEEDS),
    in_range(bank_word, CFG_COUNT_BASE, SEEDS),
    in_range(bank_word, CFG_SIGNATURE_BASE, 2 * SEEDS),
    in_range(bank_word, CFG_LBIST_MASK_BASE, MASK_WORDS),
    in_range(bank_word, CFG_SLOTS, POWER_WORDS)
  };
  assign bank_mapped = |bank_hit || bank_read_only;

  // an advance must move the lifecycle forward, one program at a time
  assign lc_refused = lc_code == '0 || lc_code <= APB_LC_CODE_WIDTH'(status_q.lifecycle) ||
      lc_busy_q || !status_q.sys_ready;

  always_comb begin
    error_d = 1'b0;
    if (!secure || !aligned) begin
      error_d = 1'b1;
    end else if (in_regs) begin
      if (pwrite_i) begin
        case (reg_index)
          REG_COMMAND, REG_IRQ_STATUS, REG_IRQ_ENABLE: error_d = 1'b0;
          REG_LC_ADVANCE: error_d = byte0 && lc_refused;
          default: error_d = 1'b1;
        endcase
      end
    end else if (in_bank && bank_mapped) begin
      error_d = pwrite_i && (bank_read_only || bank_locked_i);
    end else begin
      error_d = 1'b1;
    end
  end

  // read data
  typedef logic [CHECK_WORDS-1:0][WORD-1:0] check_words_t;
  check_words_t check_words;
  logic [CHECK_INDEX_WIDTH-1:0] check_offset;

  // the check words start on a boundary of their count, so the low address
  // bits index them
  assign check_words  = check_words_t'(check_vector_i);
  assign check_offset = bank_word[CHECK_INDEX_WIDTH-1:0];
  assign check_word   = check_words[check_offset];

  always_comb begin
    result = '{
        reserved_high: '0,
        fail_cores: lbist_status_i.fail_cores,
        reserved: '0,
        budget_error: lbist_status_i.budget_error,
        run_refusal: run_refusal_i,
        first_fail: lbist_status_i.first_fail,
        config_error: lbist_status_i.config_error,
        running: lbist_status_i.running,
        pass: lbist_status_i.pass,
        done: lbist_status_i.done
    };
    fault = '{
        wrapper: status_q.wrapper_load_failed || status_q.wrapper_check_failed,
        puf: status_q.puf_fault,
        repair: status_q.repair_fault,
        quiesce_timeout: status_q.quiesce_timeout,
        flush_check: status_q.check_failed_chains,
        entropy: status_q.entropy_alarm,
        otp: otp_error_i,
        keystore: keystore_error_i
    };
  end

  // read selects, each carrying every refusal cause of a read, so that a refused read
  // zeroes the data in the same and-or level that picks it rather than behind error_d
  assign read_enable = decide && !pwrite_i && secure && aligned;
  assign reg_read = read_enable && in_regs;
  assign bank_read = read_enable && in_bank && bank_mapped;
  assign check_read = bank_read && bank_check;
  assign wrapper_read = (reg_read && reg_index == REG_WRAPPER_STATUS) ||
      (bank_read && bank_wrapper_status);
  assign config_read = bank_read && !bank_check && !bank_wrapper_status;

  function automatic logic [WORD-1:0] pick(logic [WORD-1:0] data, logic select);
    return data & {WORD{select}};
  endfunction

  always_comb begin
    rdata_d = pick(ID_VALUE, reg_read && reg_index == REG_ID);
    rdata_d |= pick(status_q[WORD-1:0], reg_read && reg_index == REG_STATUS_LO);
    rdata_d |= pick(status_q[2*WORD-1:WORD], reg_read && reg_index == REG_STATUS_HI);
    rdata_d |= pick(WORD'(irq_status_q), reg_read && reg_index == REG_IRQ_STATUS);
    rdata_d |= pick(WORD'(irq_enable_q), reg_read && reg_index == REG_IRQ_ENABLE);
    rdata_d |= pick(WORD'(result), reg_read && reg_index == REG_RESULT);
    rdata_d |= pick(WORD'(fault), reg_read && reg_index == REG_FAULT);
    rdata_d |= pick(WORD'(puf_status_i), reg_read && reg_index == REG_PUF_STATUS);
    rdata_d |= pick(WORD'(wrapper_status_i), wrapper_read);
    rdata_d |= pick(check_word, check_read);
    rdata_d |= pick(bank_read_data_i, config_read);
  end

  // transfer response, registered so that the access phase only shows flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= decide;
      error_q <= decide && error_d;
      rdata_q <= rdata_d;
    end
  end

  assign pready_o  = ready_q;
  assign pslverr_o = error_q;
  assign prdata_o  = rdata_q;

  // the bank write is registered to keep the pins off the bank flops, and the
  // scheduler's hold from the run command on keeps every transition from
  // locking the bank in the cycle that the write lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_valid_o  <= 1'b0;
      bank_write_addr_o   <= '0;
      bank_write_data_o   <= '0;
      bank_write_strobe_o <= '0;
    end else begin
      bank_write_valid_o <= decide && pwrite_i && in_bank && !error_d;
      if (decide && pwrite_i && in_bank) begin
        bank_write_addr_o   <= bank_word;
        bank_write_data_o   <= pwdata_i;
        bank_write_strobe_o <= pstrb_i;
      end
    end
  end

  assign bank_read_addr_o = bank_word;

  // registers with their fields in byte 0, written in the decode cycle
  assign byte0_write = decide && pwrite_i && in_regs && secure && aligned && byte0;
  assign command = apb_command_t'(pwdata_i[$bits(apb_command_t)-1:0]);

  always_comb begin
    irq_set = '{
        abort_done: abort_done_i,
        alarm: alarm_i && !alarm_q,
        error: run_error_i,
        done: run_done_i
    };
    irq_clear = '0;
    irq_enable_d = irq_enable_q;
    if (byte0_write && reg_index == REG_IRQ_STATUS) begin
      irq_clear = apb_irq_t'(pwdata_i[$bits(apb_irq_t)-1:0]);
    end
    if (byte0_write && reg_index == REG_IRQ_ENABLE) begin
      irq_enable_d = apb_irq_t'(pwdata_i[$bits(apb_irq_t)-1:0]);
    end
    // an event in the cycle of the clearing write wins
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      alarm_q <= 1'b0;
      run_o <= 1'b0;
      abort_o <= 1'b0;
    end else begin
      status_q <= status_i;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
      alarm_q <= alarm_i;
      run_o <= byte0_write && reg_index == REG_COMMAND && command.run && !command.abort_session;
      abort_o <= byte0_write && reg_index == REG_COMMAND && command.abort_session;
    end
  end

  assign irq_o = irq_q;

  // lifecycle advance: one program in flight, busy until the new lifecycle shows
  assign lc_start = byte0_write && reg_index == REG_LC_ADVANCE && !lc_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_busy_q <= 1'b0;
      lc_answered_q <= 1'b0;
      lc_code_q <= '0;
      lc_request_q <= 1'b0;
    end else begin
      if (lc_start) begin
        lc_busy_q <= 1'b1;
        lc_answered_q <= 1'b0;
        lc_code_q <= lc_code;
        lc_request_q <= 1'b1;
      end else if (lc_request_q && otp_req_ready_i) begin
        lc_request_q <= 1'b0;
      end

      if (otp_rsp_valid_i) begin
        if (otp_rsp_i.error) lc_busy_q <= 1'b0;
        else lc_answered_q <= 1'b1;
      end
      if (lc_answered_q && APB_LC_CODE_WIDTH'(status_q.lifecycle) >= lc_code_q) begin
        lc_busy_q <= 1'b0;
        lc_answered_q <= 1'b0;
      end
    end
  end

  assign otp_req_valid_o = lc_request_q;
  always_comb begin
    otp_req_o = '0;
    otp_req_o.write = 1'b1;
    otp_req_o.addr = OTP_LC_ADVANCE;
    otp_req_o.wdata[LC_ADVANCE_BITS-1:0] = LC_ADVANCE_BITS'(1) << (lc_code_q - 1'b1);
  end

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // one completion per transfer
  single_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) pready_o && penable_i |=> !pready_o);

  ready_in_transfer_a :
  assert property (@(posedge clk) disable iff (!rst_n) pready_o |-> $past(psel_i));

  // the access phase of every transfer completes in its first cycle
  no_wait_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel_i && !penable_i ##1 psel_i && penable_i |-> pready_o);

  // an error carries no read data
  error_no_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr_o |-> prdata_o == '0);

  // the lock cannot arrive between the decode and the write
  bank_write_unlocked_a :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write_valid_o |-> !bank_locked_i);

  lc_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && !otp_req_ready_i |=> otp_req_valid_o && $stable(
      otp_req_o
  ));

  lc_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) otp_rsp_valid_i |-> lc_busy_q);

  irq_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq_o == |(irq_status_q & irq_enable_q));

  // every cause of pslverr
  cp_pslverr_non_secure :
  cover property (@(posedge clk) disable iff (!rst_n) decide && !secure);

  cp_pslverr_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) decide && secure && !aligned);

  cp_pslverr_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && secure && aligned && !in_regs && !(in_bank && bank_mapped));

  cp_pslverr_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && secure && aligned && pwrite_i &&
      ((in_regs && !(reg_index inside {REG_COMMAND, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                                      REG_LC_ADVANCE})) || (in_bank && bank_read_only)));

  cp_pslverr_bank_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && secure && aligned && pwrite_i && in_bank && bank_mapped && !bank_read_only &&
      bank_locked_i);

  cp_pslverr_advance_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && secure && aligned && pwrite_i && in_regs && reg_index == REG_LC_ADVANCE &&
      byte0 && lc_refused);

  // every interrupt cause
  cp_irq_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set.done);

  cp_irq_error :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set.error);

  cp_irq_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set.alarm);

  cp_irq_abort_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set.abort_done);
`endif

endmodule
