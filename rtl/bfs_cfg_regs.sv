module bfs_cfg_regs
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type mbist_status_t = bfs_pkg::mbist_status_t,
    parameter type repair_status_t = bfs_pkg::repair_status_t,
    parameter type log_t = bfs_pkg::mbist_log_t,
    parameter type puf_status_t = bfs_pkg::puf_status_t,
    parameter type wrapper_status_t = bfs_pkg::wrapper_status_t,
    parameter type lbist_cores_t = bfs_pkg::lbist_cores_t
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    // bank writes, one port per bank
    input  logic            [        CFG_BANKS-1:0]                       write_valid_i,
    input  logic            [        CFG_BANKS-1:0][  CFG_ADDR_WIDTH-1:0] write_addr_i,
    input  logic            [        CFG_BANKS-1:0][  CFG_DATA_WIDTH-1:0] write_data_i,
    input  logic            [        CFG_BANKS-1:0][CFG_DATA_WIDTH/8-1:0] write_strobe_i,
    output logic            [        CFG_BANKS-1:0]                       write_refused_o,
    // bank read, data one cycle after the address
    input  logic                                                          read_bank_i,
    input  logic            [   CFG_ADDR_WIDTH-1:0]                       read_addr_i,
    output logic            [   CFG_DATA_WIDTH-1:0]                       read_data_o,
    // cpu bank read, data in the same cycle
    input  logic            [   CFG_ADDR_WIDTH-1:0]                       cpu_read_addr_i,
    output logic            [   CFG_DATA_WIDTH-1:0]                       cpu_read_data_o,
    // transition control
    input  logic            [        CFG_BANKS-1:0]                       lock_i,
    input  logic                                                          unlock_i,
    output logic            [        CFG_BANKS-1:0]                       locked_o,
    input  logic                                                          commit_i,
    input  logic                                                          commit_bank_i,
    // active copy
    output scan_cfg_t                                                     active_o,
    output logic            [        CFG_BANKS-1:0]                       bank_flush_slow_o,
    // quiesce limit of each bank, for the acknowledge wait of the transition it asks for
    output quiesce_limit_t  [        CFG_BANKS-1:0]                       bank_quiesce_limit_o,
    // flush decision and edge slots of each bank, for the entry flush
    output logic            [        CFG_BANKS-1:0]                       bank_flush_stagger_o,
    output core_slots_t     [        CFG_BANKS-1:0]                       bank_slots_o,
    // mode and instruction codes of each bank, for the code check of the locked bank
    output mode_e           [        CFG_BANKS-1:0]                       bank_mode_o,
    output wir_codes_t      [        CFG_BANKS-1:0]                       bank_wir_codes_o,
    output logic            [  CFG.LBIST_SEEDS-1:0][      PRPG_WIDTH-1:0] lbist_seed_o,
    output logic            [  CFG.LBIST_SEEDS-1:0][SEED_COUNT_WIDTH-1:0] lbist_count_o,
    output logic            [  CFG.LBIST_SEEDS-1:0][      MISR_WIDTH-1:0] lbist_signature_o,
    output logic            [   CFG.NUM_CHAINS-1:0]                       lbist_mask_o,
    output logic            [  CFG.LBIST_SEEDS-1:0][       MAX_CORES-1:0] lbist_skip_o,
    // seed-table and budget checks of the active copy, lbist_table_ok_o covering both
    output logic                                                          lbist_table_ok_o,
    output logic                                                          lbist_budget_ok_o,
    output mbist_cfg_t                                                    mbist_cfg_o,
    output mbist_element_t  [   MBIST_ELEMENTS-1:0]                       mbist_table_o,
    output logic                                                          mbist_table_ok_o,
    // memory BIST results, read only in both read paths
    input  mbist_status_t                                                 mbist_status_i,
    input  repair_status_t                                                repair_status_i,
    input  log_t            [MBIST_LOG_ENTRIES-1:0]                       mbist_log_i,
    // PUF and wrapper status words, read only in both read paths
    input  puf_status_t                                                   puf_status_i,
    input  wrapper_status_t                                               wrapper_status_i,
    // LBIST cores word, read only in both read paths; its reserved bits read as zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  lbist_cores_t                                                  lbist_cores_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SEEDS = CFG.LBIST_SEEDS;
  localparam int unsigned MASK_WORDS = mask_words(CFG);
  localparam int unsigned WORD = CFG_DATA_WIDTH;

  typedef struct packed {
    scan_cfg_t scan;
    mbist_cfg_t mbist;
    mbist_element_t [MBIST_ELEMENTS-1:0] element;
    logic [SEEDS-1:0][PRPG_WIDTH-1:0] seed;
    logic [SEEDS-1:0][SEED_COUNT_WIDTH-1:0] count;
    logic [SEEDS-1:0][MAX_CORES-1:0] skip;
    logic [SEEDS-1:0][MISR_WIDTH-1:0] signature;
    logic [CFG.NUM_CHAINS-1:0] mask;
  } bank_t;

  localparam scan_cfg_t SCAN_RESET = '{
      mode: MODE_MISSION,
      flush_slow: 1'b0,
      stagger: 1'b0,
      flush_stagger: 1'b0,
      slots: core_slots_reset(CFG),
      weights: '0,
      budget: '1,
      chain_length: CHAIN_LENGTH_WIDTH'(CFG.MAX_CHAIN_LEN),
      fill: FILL_WIDTH'(DEFAULT_FILL),
      dead_cycles: DEAD_CYCLES_WIDTH'(DEFAULT_DEAD_CYCLES),
      group_gap: GROUP_GAP_WIDTH'(DEFAULT_GROUP_GAP),
      quiesce_limit: QUIESCE_LIMIT_WIDTH'(DEFAULT_QUIESCE_LIMIT),
      lbist_seeds: LBIST_SEEDS_WIDTH'(1),
      wir_codes: wir_codes_reset(CFG)
  };

  localparam bank_t BANK_RESET = '{scan: SCAN_RESET, mbist: '0, element: '0, default: '0};

  bank_t [CFG_BANKS-1:0] bank_q;
  bank_t active_q;
  logic [CFG_BANKS-1:0] locked_q;
  logic active_table_ok_q;

  // bytes with their strobe set take the new data
  function automatic logic [WORD-1:0] merge(logic [WORD-1:0] old, logic [WORD-1:0] data,
                                            logic [WORD/8-1:0] strobe);
    logic [WORD-1:0] next;
    for (int unsigned k = 0; k < WORD / 8; k++) begin
      next[8*k+:8] = strobe[k] ? data[8*k+:8] : old[8*k+:8];
    end
    return next;
  endfunction

  // the scalar words as they read back, each from a few fields of the settings
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD-1:0] mode_word(scan_cfg_t scan);
    logic [WORD-1:0] word;
    word = WORD'(scan.mode);
    word[FLUSH_SLOW_BIT] = scan.flush_slow;
    word[STAGGER_BIT] = scan.stagger;
    return word;
  endfunction

  function automatic logic [WORD-1:0] scan_word(scan_cfg_t scan);
    logic [WORD-1:0] word;
    word = '0;
    word[CHAIN_LENGTH_LSB+:CHAIN_LENGTH_WIDTH] = scan.chain_length;
    word[FILL_LSB+:FILL_WIDTH] = scan.fill;
    return word;
  endfunction

  function automatic logic [WORD-1:0] timing_word(scan_cfg_t scan);
    logic [WORD-1:0] word;
    word = '0;
    word[DEAD_CYCLES_LSB+:DEAD_CYCLES_WIDTH] = scan.dead_cycles;
    word[GROUP_GAP_LSB+:GROUP_GAP_WIDTH] = scan.group_gap;
    word[QUIESCE_LIMIT_LSB+:QUIESCE_LIMIT_WIDTH] = scan.quiesce_limit;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // codes, weights, slots and skip bits of cores beyond the configuration read as zero and
  // ignore writes
  localparam logic [WORD-1:0] WRAPPER_MASK = {WORD{1'b1}} >> (WORD - wir_chain_length(CFG));
  localparam logic [MAX_CORES-1:0] CORE_MASK = MAX_CORES'((1 << CFG.NUM_CORES) - 1);
  localparam int unsigned WEIGHT_WORDS = MAX_CORES / WEIGHTS_PER_WORD;
  localparam int unsigned SLOTS_WIDTH = $bits(core_slots_t);

  function automatic wir_codes_t wrapper_fields(logic [WORD-1:0] word);
    return wir_codes_t'(word & WRAPPER_MASK);
  endfunction

  function automatic core_weights_t weight_fields(core_weights_t weights);
    core_weights_t fields;
    for (int unsigned k = 0; k < MAX_CORES; k++) fields[k] = CORE_MASK[k] ? weights[k] : '0;
    return fields;
  endfunction

  function automatic core_slots_t slot_fields(logic [SLOTS_WIDTH-1:0] bits);
    core_slots_t fields;
    fields = core_slots_t'(bits);
    for (int unsigned k = 0; k < MAX_CORES; k++) if (!CORE_MASK[k]) fields[k] = '0;
    return fields;
  endfunction

  // a count word holds the pattern count and the skip mask of its seed
  function automatic logic [WORD-1:0] count_word(logic [SEED_COUNT_WIDTH-1:0] count,
                                                 logic [MAX_CORES-1:0] skip);
    logic [WORD-1:0] word;
    word = WORD'(count);
    word[SKIP_LSB+:MAX_CORES] = skip;
    return word;
  endfunction

  // memory BIST words keep their fields only, and no mask bit of a memory that is not there
  localparam logic [MAX_MEMS-1:0] MEMORY_MASK = MAX_MEMS'((1 << CFG.NUM_MEMS) - 1);

  function automatic mbist_cfg_t mbist_fields(logic [WORD-1:0] word);
    mbist_cfg_t fields;
    fields = mbist_cfg_t'(word);
    fields.reserved_high = '0;
    fields.reserved = '0;
    fields.reserved_low = '0;
    fields.memories = fields.memories & MEMORY_MASK;
    return fields;
  endfunction

  function automatic mbist_element_t element_fields(logic [WORD-1:0] word);
    mbist_element_t fields;
    fields = mbist_element_t'(word);
    fields.reserved = '0;
    return fields;
  endfunction

  // one word written into a bank image; each target merges with its own old
  // value, so the strobes add no read mux to the write path
  function automatic bank_t write_word(bank_t bank, logic [CFG_ADDR_WIDTH-1:0] addr,
                                       logic [WORD-1:0] data, logic [WORD/8-1:0] strobe);
    bank_t next;
    // no field reaches the top byte
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    next = bank;
    case (addr)
      CFG_MODE: begin
        word = merge(mode_word(bank.scan), data, strobe);
        next.scan.mode = mode_e'(word[$bits(mode_e)-1:0]);
        next.scan.flush_slow = word[FLUSH_SLOW_BIT];
        next.scan.stagger = word[STAGGER_BIT];
      end
      CFG_SCAN: begin
        word = merge(scan_word(bank.scan), data, strobe);
        next.scan.chain_length = word[CHAIN_LENGTH_LSB+:CHAIN_LENGTH_WIDTH];
        next.scan.fill = word[FILL_LSB+:FILL_WIDTH];
      end
      CFG_TIMING: begin
        word = merge(timing_word(bank.scan), data, strobe);
        next.scan.dead_cycles = word[DEAD_CYCLES_LSB+:DEAD_CYCLES_WIDTH];
        next.scan.group_gap = word[GROUP_GAP_LSB+:GROUP_GAP_WIDTH];
        next.scan.quiesce_limit = word[QUIESCE_LIMIT_LSB+:QUIESCE_LIMIT_WIDTH];
      end
      CFG_LBIST: begin
        word = merge(WORD'(bank.scan.lbist_seeds), data, strobe);
        next.scan.lbist_seeds = word[LBIST_SEEDS_WIDTH-1:0];
      end
      CFG_MBIST: next.mbist = mbist_fields(merge(WORD'(bank.mbist), data, strobe));
      CFG_WRAPPER:
      next.scan.wir_codes = wrapper_fields(merge(WORD'(bank.scan.wir_codes), data, strobe));
      CFG_SLOTS: begin
        word = merge(WORD'(bank.scan.slots), data, strobe);
        next.scan.slots = slot_fields(word[SLOTS_WIDTH-1:0]);
      end
      CFG_BUDGET: begin
        word = merge(WORD'(bank.scan.budget), data, strobe);
        next.scan.budget = word[BUDGET_WIDTH-1:0];
      end
      default: begin
        for (int unsigned w = 0; w < WEIGHT_WORDS; w++) begin
          if (addr == CFG_WEIGHT_BASE + CFG_ADDR_WIDTH'(w)) begin
            next.scan.weights[w*WEIGHTS_PER_WORD+:WEIGHTS_PER_WORD] =
                merge(bank.scan.weights[w*WEIGHTS_PER_WORD+:WEIGHTS_PER_WORD], data, strobe);
            next.scan.weights = weight_fields(next.scan.weights);
          end
        end
        for (int unsigned e = 0; e < MBIST_ELEMENTS; e++) begin
          if (addr == CFG_ELEMENT_BASE + CFG_ADDR_WIDTH'(e))
            next.element[e] = element_fields(merge(WORD'(bank.element[e]), data, strobe));
        end
        for (int unsigned i = 0; i < SEEDS; i++) begin
          if (addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i))
            next.seed[i][WORD-1:0] = merge(bank.seed[i][WORD-1:0], data, strobe);
          if (addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i + 1))
            next.seed[i][2*WORD-1:WORD] = merge(bank.seed[i][2*WORD-1:WORD], data, strobe);
          if (addr == CFG_COUNT_BASE + CFG_ADDR_WIDTH'(i)) begin
            word = merge(count_word(bank.count[i], bank.skip[i]), data, strobe);
            next.count[i] = word[SEED_COUNT_WIDTH-1:0];
            next.skip[i] = word[SKIP_LSB+:MAX_CORES] & CORE_MASK;
          end
          if (addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i))
            next.signature[i][WORD-1:0] = merge(bank.signature[i][WORD-1:0], data, strobe);
          if (addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i + 1))
            next.signature[i][2*WORD-1:WORD] = merge(
                bank.signature[i][2*WORD-1:WORD], data, strobe
            );
        end
        for (int unsigned w = 0; w < MASK_WORDS; w++) begin
          if (addr == CFG_LBIST_MASK_BASE + CFG_ADDR_WIDTH'(w))
            next.mask[w*WORD+:WORD] = merge(bank.mask[w*WORD+:WORD], data, strobe);
        end
      end
    endcase
    return next;
  endfunction

  // one word read from a bank image, as an and-or of the mapped words so that
  // the select is a balanced tree rather than a priority chain
  function automatic logic [WORD-1:0] read_word(bank_t bank, logic [CFG_ADDR_WIDTH-1:0] addr);
    logic [WORD-1:0] data;
    data = '0;
    data |= mode_word(bank.scan) & {WORD{addr == CFG_MODE}};
    data |= scan_word(bank.scan) & {WORD{addr == CFG_SCAN}};
    data |= timing_word(bank.scan) & {WORD{addr == CFG_TIMING}};
    data |= WORD'(bank.scan.lbist_seeds) & {WORD{addr == CFG_LBIST}};
    data |= WORD'(bank.mbist) & {WORD{addr == CFG_MBIST}};
    data |= WORD'(bank.scan.wir_codes) & {WORD{addr == CFG_WRAPPER}};
    for (int unsigned w = 0; w < WEIGHT_WORDS; w++) begin
      data |= WORD'(bank.scan.weights[w*WEIGHTS_PER_WORD+:WEIGHTS_PER_WORD]) &
          {WORD{addr == CFG_WEIGHT_BASE + CFG_ADDR_WIDTH'(w)}};
    end
    data |= WORD'(bank.scan.slots) & {WORD{addr == CFG_SLOTS}};
    data |= WORD'(bank.scan.budget) & {WORD{addr == CFG_BUDGET}};
    for (int unsigned e = 0; e < MBIST_ELEMENTS; e++) begin
      data |= WORD'(bank.element[e]) & {WORD{addr == CFG_ELEMENT_BASE + CFG_ADDR_WIDTH'(e)}};
    end
    for (int unsigned i = 0; i < SEEDS; i++) begin
      data |= bank.seed[i][WORD-1:0] & {WORD{addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i)}};
      data |= bank.seed[i][2*WORD-1:WORD] &
          {WORD{addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i + 1)}};
      data |= count_word(
          bank.count[i], bank.skip[i]
      ) & {WORD{addr == CFG_COUNT_BASE + CFG_ADDR_WIDTH'(i)}};
      data |= bank.signature[i][WORD-1:0] &
          {WORD{addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i)}};
      data |= bank.signature[i][2*WORD-1:WORD] &
          {WORD{addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i + 1)}};
    end
    for (int unsigned w = 0; w < MASK_WORDS; w++) begin
      data |= bank.mask[w*WORD+:WORD] & {WORD{addr == CFG_LBIST_MASK_BASE + CFG_ADDR_WIDTH'(w)}};
    end
    return data;
  endfunction

  // banks and locks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < CFG_BANKS; b++) bank_q[b] <= BANK_RESET;
      locked_q <= '0;
      write_refused_o <= '0;
    end else begin
      for (int unsigned b = 0; b < CFG_BANKS; b++) begin
        if (write_valid_i[b] && !locked_q[b] && !lock_i[b]) begin
          bank_q[b] <= write_word(bank_q[b], write_addr_i[b], write_data_i[b], write_strobe_i[b]);
        end
      end
      // the lock arrives one cycle after acceptance, so it refuses at once
      write_refused_o <= write_valid_i & (locked_q | lock_i);
      locked_q <= (unlock_i ? '0 : locked_q) | lock_i;
    end
  end

  // seed-table check of the locked bank, one adder level per stage. A bank
  // stays locked through the flush before its commit, so these six stages
  // have long settled when the result is taken with the active copy.
  localparam int unsigned TABLE_SLOTS = 16;
  localparam int unsigned PAIR_WIDTH = SEED_COUNT_WIDTH + 1;
  localparam int unsigned QUAD_WIDTH = SEED_COUNT_WIDTH + 2;
  localparam int unsigned HALF_WIDTH = SEED_COUNT_WIDTH + 3;
  localparam int unsigned TOTAL_WIDTH = SEED_COUNT_WIDTH + 4;
  localparam logic [TOTAL_WIDTH-1:0] TOTAL_LIMIT = TOTAL_WIDTH'(1) << 20;

  logic table_bank_q;
  logic [TABLE_SLOTS-1:0][SEED_COUNT_WIDTH-1:0] table_count_q;
  logic [TABLE_SLOTS/2-1:0][PAIR_WIDTH-1:0] table_pair_q;
  logic [TABLE_SLOTS/4-1:0][QUAD_WIDTH-1:0] table_quad_q;
  logic [1:0][HALF_WIDTH-1:0] table_half_q;
  logic [TOTAL_WIDTH-1:0] table_total_q;
  logic [SEEDS-1:0] table_zero_seed_q;
  logic [4:0] table_shape_ok_q;
  logic table_ok_q;

  // The checks keep the bank of the last lock. An unlock before their end (a quiesce timeout)
  // would otherwise switch the seed count under a running budget check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_bank_q <= 1'b0;
    else if (|lock_i) table_bank_q <= lock_i[BANK_CPU];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_count_q <= '0;
      table_pair_q <= '0;
      table_quad_q <= '0;
      table_half_q <= '0;
      table_total_q <= '0;
      table_zero_seed_q <= '0;
      table_shape_ok_q <= '0;
      table_ok_q <= 1'b0;
    end else begin
      // seeds in use
      table_count_q <= '0;
      for (int unsigned i = 0; i < SEEDS; i++) begin
        if (LBIST_SEEDS_WIDTH'(i) < bank_q[table_bank_q].scan.lbist_seeds) begin
          table_count_q[i] <= bank_q[table_bank_q].count[i];
          table_zero_seed_q[i] <= (bank_q[table_bank_q].seed[i] == '0);
        end else begin
          table_zero_seed_q[i] <= 1'b0;
        end
      end
      table_shape_ok_q[0] <= bank_q[table_bank_q].scan.lbist_seeds != '0 &&
          bank_q[table_bank_q].scan.lbist_seeds <= LBIST_SEEDS_WIDTH'(SEEDS);

      // count total
      for (int unsigned i = 0; i < TABLE_SLOTS / 2; i++) begin
        table_pair_q[i] <= PAIR_WIDTH'(table_count_q[2*i]) + PAIR_WIDTH'(table_count_q[2*i+1]);
      end
      table_shape_ok_q[1] <= table_shape_ok_q[0] && (table_zero_seed_q == '0);
      for (int unsigned i = 0; i < TABLE_SLOTS / 4; i++) begin
        table_quad_q[i] <= QUAD_WIDTH'(table_pair_q[2*i]) + QUAD_WIDTH'(table_pair_q[2*i+1]);
      end
      table_shape_ok_q[2] <= table_shape_ok_q[1];
      for (int unsigned i = 0; i < 2; i++) begin
        table_half_q[i] <= HALF_WIDTH'(table_quad_q[2*i]) + HALF_WIDTH'(table_quad_q[2*i+1]);
      end
      table_shape_ok_q[3] <= table_shape_ok_q[2];
      table_total_q <= TOTAL_WIDTH'(table_half_q[0]) + TOTAL_WIDTH'(table_half_q[1]);
      table_shape_ok_q[4] <= table_shape_ok_q[3];

      table_ok_q <= table_shape_ok_q[4] && table_total_q != '0 && table_total_q <= TOTAL_LIMIT;
    end
  end

  // flush decision of each bank, in two stages. It is final two cycles after a lock pulse, one
  // cycle before the transition sequencer reads it for the entry flush.
  localparam int unsigned WEIGHT_PAIR_WIDTH = WEIGHT_WIDTH + 1;
  localparam int unsigned WEIGHT_TOTAL_WIDTH = WEIGHT_WIDTH + 3;

  logic [CFG_BANKS-1:0][MAX_CORES/2-1:0][WEIGHT_PAIR_WIDTH-1:0] weight_pair_q;
  logic [CFG_BANKS-1:0][WEIGHT_TOTAL_WIDTH-1:0] weight_total;
  logic [CFG_BANKS-1:0] flush_stagger_q;
  bank_t [CFG_BANKS-1:0] bank_image;

  always_comb begin
    for (int unsigned b = 0; b < CFG_BANKS; b++) begin
      weight_total[b] = (WEIGHT_TOTAL_WIDTH'(weight_pair_q[b][0]) +
                         WEIGHT_TOTAL_WIDTH'(weight_pair_q[b][1])) +
          (WEIGHT_TOTAL_WIDTH'(weight_pair_q[b][2]) + WEIGHT_TOTAL_WIDTH'(weight_pair_q[b][3]));
      bank_image[b] = bank_q[b];
      bank_image[b].scan.flush_stagger = flush_stagger_q[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_pair_q   <= '0;
      flush_stagger_q <= '0;
    end else begin
      for (int unsigned b = 0; b < CFG_BANKS; b++) begin
        for (int unsigned p = 0; p < MAX_CORES / 2; p++) begin
          weight_pair_q[b][p] <= WEIGHT_PAIR_WIDTH'(bank_q[b].scan.weights[2*p]) +
              WEIGHT_PAIR_WIDTH'(bank_q[b].scan.weights[2*p+1]);
        end
        flush_stagger_q[b] <= bank_q[b].scan.stagger || bank_q[b].scan.budget < weight_total[b];
      end
    end
  end

  // budget check of the locked bank, started by the lock
  logic budget_done;
  logic budget_ok;

  bfs_budget_check #(
      .CFG(CFG)
  ) u_budget_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .start_i  (|lock_i),
      .seeds_i  (bank_q[table_bank_q].scan.lbist_seeds),
      .skip_i   (bank_q[table_bank_q].skip),
      .stagger_i(bank_q[table_bank_q].scan.stagger),
      .slots_i  (bank_q[table_bank_q].scan.slots),
      .weights_i(bank_q[table_bank_q].scan.weights),
      .budget_i (bank_q[table_bank_q].scan.budget),
      .done_o   (budget_done),
      .ok_o     (budget_ok)
  );

  // memory BIST word check of the locked bank, in two stages
  localparam logic [MBIST_ELEMENT_COUNT_WIDTH-1:0] ELEMENT_COUNT_MAX =
      MBIST_ELEMENT_COUNT_WIDTH'(MBIST_ELEMENTS);
  localparam logic [MBIST_OP_COUNT_WIDTH-1:0] OP_COUNT_MAX =
      MBIST_OP_COUNT_WIDTH'(MBIST_ELEMENT_OPS);

  // the check reads the masks, the algorithm and the element count
  /* verilator lint_off UNUSEDSIGNAL */
  mbist_cfg_t check_mbist;
  /* verilator lint_on UNUSEDSIGNAL */
  logic check_masks_ok_q;
  logic check_programmed_q;
  logic check_count_ok_q;
  logic [MBIST_ELEMENTS-1:0] check_element_ok_q;
  logic mbist_table_ok_q;
  logic active_mbist_ok_q;

  assign check_mbist = bank_q[table_bank_q].mbist;

  // element 0 must write before any read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic element_reads(mbist_element_t element);
    logic reads;
    reads = 1'b0;
    for (int unsigned k = 0; k < MBIST_ELEMENT_OPS; k++) begin
      if (MBIST_OP_COUNT_WIDTH'(k) < element.op_count && element.ops[k] inside {MARCH_R0, MARCH_R1})
        reads = 1'b1;
    end
    return reads;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_masks_ok_q   <= 1'b0;
      check_programmed_q <= 1'b0;
      check_count_ok_q   <= 1'b0;
      check_element_ok_q <= '0;
      mbist_table_ok_q   <= 1'b0;
    end else begin
      check_masks_ok_q <= check_mbist.backgrounds != '0 && check_mbist.memories != '0;
      check_programmed_q <= check_mbist.algorithm == ALGO_PROGRAMMED;
      check_count_ok_q <= check_mbist.element_count != '0 &&
          check_mbist.element_count <= ELEMENT_COUNT_MAX;
      for (int unsigned e = 0; e < MBIST_ELEMENTS; e++) begin
        check_element_ok_q[e] <= MBIST_ELEMENT_COUNT_WIDTH'(e) >= check_mbist.element_count ||
            (bank_q[table_bank_q].element[e].op_count != '0 &&
             bank_q[table_bank_q].element[e].op_count <= OP_COUNT_MAX &&
             (e != 0 || !element_reads(bank_q[table_bank_q].element[e])));
      end

      mbist_table_ok_q <= check_masks_ok_q &&
          (!check_programmed_q || (check_count_ok_q && &check_element_ok_q));
    end
  end

  // active copy, loaded only at a commit
  logic active_budget_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= BANK_RESET;
      active_table_ok_q <= 1'b0;
      active_budget_ok_q <= 1'b0;
      active_mbist_ok_q <= 1'b0;
    end else if (commit_i) begin
      active_q <= bank_image[commit_bank_i];
      active_table_ok_q <= table_ok_q;
      active_budget_ok_q <= budget_ok;
      active_mbist_ok_q <= mbist_table_ok_q;
    end
  end

  // result words at 0xC0 and fail log at 0xD0, indexed by the low address bits like the check
  // vector, so that they sit beside the bank select rather than in series with it
  localparam int unsigned RESULT_WORDS = 4;
  localparam int unsigned LOG_WORDS = 2 * MBIST_LOG_ENTRIES;

  logic [RESULT_WORDS-1:0][WORD-1:0] result_words;
  logic [LOG_WORDS-1:0][WORD-1:0] log_words;
  mbist_outcome_e [MAX_MEMS-1:0] outcome;

  always_comb begin
    outcome = mbist_status_i.outcome;
    for (int unsigned m = CFG.NUM_MEMS; m < MAX_MEMS; m++) outcome[m] = OUTCOME_NONE;
    result_words[0] = WORD'({
      mbist_status_i.config_error, mbist_status_i.running, mbist_status_i.pass, mbist_status_i.done
    });
    result_words[0][MBIST_LOG_COUNT_LSB+:MBIST_LOG_COUNT_WIDTH] = mbist_status_i.log_count;
    result_words[1] = WORD'(outcome);
    result_words[2] = WORD'(mbist_status_i.fail_count);
    result_words[3] = WORD'(repair_status_i);
    for (int unsigned e = 0; e < MBIST_LOG_ENTRIES; e++) begin
      log_words[2*e] = mbist_log_i[e][WORD-1:0] &
          {WORD{MBIST_LOG_COUNT_WIDTH'(e) < mbist_status_i.log_count}};
      log_words[2*e+1] = mbist_log_i[e][2*WORD-1:WORD] &
          {WORD{MBIST_LOG_COUNT_WIDTH'(e) < mbist_status_i.log_count}};
    end
  end

  // the status words of the PUF, the wrappers and the LBIST cores
  logic [WORD-1:0] lbist_cores_word;
  logic [2:0][WORD-1:0] status_words;

  always_comb begin
    lbist_cores_t cores;
    cores = '0;
    cores.budget_error = lbist_cores_i.budget_error;
    cores.fail_cores = lbist_cores_i.fail_cores & CORE_MASK;
    lbist_cores_word = WORD'(cores);
  end

  assign status_words = {lbist_cores_word, WORD'(wrapper_status_i), WORD'(puf_status_i)};

  function automatic logic [WORD-1:0] result_word(
      logic [CFG_ADDR_WIDTH-1:0] addr, logic [RESULT_WORDS-1:0][WORD-1:0] results,
      logic [LOG_WORDS-1:0][WORD-1:0] log, logic [2:0][WORD-1:0] status);
    logic result_hit;
    logic log_hit;
    logic puf_hit;
    logic wrapper_hit;
    logic lbist_cores_hit;
    result_hit = addr[CFG_ADDR_WIDTH-1:2] == CFG_MBIST_RESULT[CFG_ADDR_WIDTH-1:2];
    log_hit = addr[CFG_ADDR_WIDTH-1:4] == CFG_FAIL_LOG_BASE[CFG_ADDR_WIDTH-1:4];
    puf_hit = addr == CFG_PUF_STATUS;
    wrapper_hit = addr == CFG_WRAPPER_STATUS;
    lbist_cores_hit = addr == CFG_LBIST_CORES;
    return (results[addr[1:0]] & {WORD{result_hit}}) | (log[addr[3:0]] & {WORD{log_hit}}) |
        (status[0] & {WORD{puf_hit}}) | (status[1] & {WORD{wrapper_hit}}) |
        (status[2] & {WORD{lbist_cores_hit}});
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_o <= '0;
    end else begin
      read_data_o <= read_word(bank_q[read_bank_i], read_addr_i) |
          result_word(read_addr_i, result_words, log_words, status_words);
    end
  end

  assign cpu_read_data_o = read_word(
      bank_q[BANK_CPU], cpu_read_addr_i
  ) | result_word(
      cpu_read_addr_i, result_words, log_words, status_words
  );

  assign locked_o = locked_q;
  assign active_o = active_q.scan;

  // the entry flush runs at the rate and with the slots of the bank it will commit
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_flush_slow
    assign bank_flush_slow_o[b] = bank_q[b].scan.flush_slow;
    assign bank_flush_stagger_o[b] = flush_stagger_q[b];
    assign bank_slots_o[b] = bank_q[b].scan.slots;
  end

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_quiesce_limit
    assign bank_quiesce_limit_o[b] = bank_q[b].scan.quiesce_limit;
  end

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_wrapper
    assign bank_mode_o[b] = bank_q[b].scan.mode;
    assign bank_wir_codes_o[b] = bank_q[b].scan.wir_codes;
  end
  assign lbist_seed_o = active_q.seed;
  assign lbist_count_o = active_q.count;
  assign lbist_signature_o = active_q.signature;
  assign lbist_mask_o = active_q.mask;
  assign lbist_skip_o = active_q.skip;
  assign lbist_table_ok_o = active_table_ok_q && active_budget_ok_q;
  assign lbist_budget_ok_o = active_budget_ok_q;
  assign mbist_cfg_o = active_q.mbist;
  assign mbist_table_o = active_q.element;
  assign mbist_table_ok_o = active_mbist_ok_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // the active copy changes only at a commit, and then to the named bank
  active_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_i |=> $stable(active_q));

  active_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |=> active_q == $past(
      commit_bank_i ? bank_image[BANK_CPU] : bank_image[BANK_TAP]
  ));

  // a bank image holds no flush decision of its own
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_flush_field
    bank_flush_field_a :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_q[b].scan.flush_stagger);
  end

  // no write lands in a locked bank, also in the cycle of the lock
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_lock_check
    locked_bank_a :
    assert property (@(posedge clk) disable iff (!rst_n) locked_q[b] || lock_i[b] |=> $stable(
        bank_q[b]
    ));
  end

  initial begin
    assert (SEEDS >= 1 && SEEDS <= 16)
    else $fatal(1, "the seed-table check sums at most 16 counts");
  end

  // the table check has settled on the committed bank
  localparam int unsigned TABLE_STAGES = 6;

  logic [2:0] lock_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_age_q <= '0;
    end else if (locked_q == '0) begin
      lock_age_q <= '0;
    end else if (lock_age_q != '1) begin
      lock_age_q <= lock_age_q + 1'b1;
    end
  end

  table_settled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i |-> locked_q[commit_bank_i] && lock_age_q >= 3'(TABLE_STAGES));

  budget_settled_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |-> budget_done);

  // the flush decision of a locked bank has settled from the second cycle of the lock on
  function automatic logic flush_stagger_reference(logic stagger, core_weights_t weights,
                                                   logic [BUDGET_WIDTH-1:0] budget);
    logic [WEIGHT_TOTAL_WIDTH-1:0] total;
    total = '0;
    for (int unsigned k = 0; k < MAX_CORES; k++) total = total + WEIGHT_TOTAL_WIDTH'(weights[k]);
    return stagger || budget < total;
  endfunction

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_flush_settled
    flush_stagger_settled_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        locked_q[b] && lock_age_q >= 3'd1 |-> flush_stagger_q[b] == flush_stagger_reference(
        bank_q[b].scan.stagger, bank_q[b].scan.weights, bank_q[b].scan.budget
    ));
  end

  // no code of a core beyond the configuration is ever stored
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_wrapper_check
    wrapper_fields_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (WORD'(bank_q[b].scan.wir_codes) & ~WRAPPER_MASK) == '0);
  end

  // nor a weight, slot or skip bit of such a core
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_core_check
    for (genvar k = CFG.NUM_CORES; k < MAX_CORES; k++) begin : g_absent
      core_fields_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_q[b].scan.weights[k] == '0 && bank_q[b].scan.slots[k] == '0);
    end
    core_skip_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_q[b].skip & {SEEDS{~CORE_MASK}}) == '0);
  end

  commit_unlocked_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_i && |lock_i));
`endif

endmodule
