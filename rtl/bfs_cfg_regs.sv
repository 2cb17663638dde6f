module bfs_cfg_regs
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // bank writes, 0 TAP and 1 CPU
    input  logic      [                1:0]                       write_valid_i,
    input  logic      [                1:0][  CFG_ADDR_WIDTH-1:0] write_addr_i,
    input  logic      [                1:0][  CFG_DATA_WIDTH-1:0] write_data_i,
    output logic      [                1:0]                       write_refused_o,
    // bank read, data one cycle after the address
    input  logic                                                  read_bank_i,
    input  logic      [ CFG_ADDR_WIDTH-1:0]                       read_addr_i,
    output logic      [ CFG_DATA_WIDTH-1:0]                       read_data_o,
    // transition control
    input  logic      [                1:0]                       lock_i,
    input  logic                                                  unlock_i,
    output logic      [                1:0]                       locked_o,
    input  logic                                                  commit_i,
    input  logic                                                  commit_bank_i,
    // active copy
    output scan_cfg_t                                             active_o,
    output logic      [                1:0]                       bank_flush_slow_o,
    output logic      [CFG.LBIST_SEEDS-1:0][      PRPG_WIDTH-1:0] lbist_seed_o,
    output logic      [CFG.LBIST_SEEDS-1:0][SEED_COUNT_WIDTH-1:0] lbist_count_o,
    output logic      [CFG.LBIST_SEEDS-1:0][      MISR_WIDTH-1:0] lbist_signature_o,
    output logic      [ CFG.NUM_CHAINS-1:0]                       lbist_mask_o,
    output logic                                                  lbist_table_ok_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned SEEDS = CFG.LBIST_SEEDS;
  localparam int unsigned MASK_WORDS = mask_words(CFG);
  localparam int unsigned WORD = CFG_DATA_WIDTH;
  localparam int unsigned SEED_FIELD_WIDTH = 5;

  typedef struct packed {
    scan_cfg_t scan;
    logic [SEEDS-1:0][PRPG_WIDTH-1:0] seed;
    logic [SEEDS-1:0][SEED_COUNT_WIDTH-1:0] count;
    logic [SEEDS-1:0][MISR_WIDTH-1:0] signature;
    logic [CFG.NUM_CHAINS-1:0] mask;
  } bank_t;

  localparam scan_cfg_t SCAN_RESET = '{
      mode: MODE_MISSION,
      flush_slow: 1'b0,
      chain_length: 13'(CFG.MAX_CHAIN_LEN),
      fill: 8'(DEFAULT_FILL),
      dead_cycles: 4'(DEFAULT_DEAD_CYCLES),
      group_gap: 4'(DEFAULT_GROUP_GAP),
      quiesce_limit: 8'(DEFAULT_QUIESCE_LIMIT),
      lbist_seeds: 5'd1
  };

  localparam bank_t BANK_RESET = '{scan: SCAN_RESET, default: '0};

  bank_t [BANKS-1:0] bank_q;
  bank_t active_q;
  logic [BANKS-1:0] locked_q;
  logic active_table_ok_q;

  // one word written into a bank image
  function automatic bank_t write_word(bank_t bank, logic [CFG_ADDR_WIDTH-1:0] addr,
                                       logic [WORD-1:0] data);
    bank_t next;
    next = bank;
    case (addr)
      CFG_MODE: begin
        next.scan.mode = mode_e'(data[2:0]);
        next.scan.flush_slow = data[3];
      end
      CFG_SCAN: begin
        next.scan.chain_length = data[12:0];
        next.scan.fill = data[23:16];
      end
      CFG_TIMING: begin
        next.scan.dead_cycles = data[3:0];
        next.scan.group_gap = data[11:8];
        next.scan.quiesce_limit = data[23:16];
      end
      CFG_LBIST: next.scan.lbist_seeds = data[SEED_FIELD_WIDTH-1:0];
      default: begin
        for (int unsigned i = 0; i < SEEDS; i++) begin
          if (addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i)) next.seed[i][31:0] = data;
          if (addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i + 1)) next.seed[i][63:32] = data;
          if (addr == CFG_COUNT_BASE + CFG_ADDR_WIDTH'(i))
            next.count[i] = data[SEED_COUNT_WIDTH-1:0];
          if (addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i)) next.signature[i][31:0] = data;
          if (addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i + 1))
            next.signature[i][63:32] = data;
        end
        for (int unsigned w = 0; w < MASK_WORDS; w++) begin
          if (addr == CFG_LBIST_MASK_BASE + CFG_ADDR_WIDTH'(w)) next.mask[w*WORD+:WORD] = data;
        end
      end
    endcase
    return next;
  endfunction

  // one word read from a bank image
  function automatic logic [WORD-1:0] read_word(bank_t bank, logic [CFG_ADDR_WIDTH-1:0] addr);
    logic [WORD-1:0] data;
    data = '0;
    case (addr)
      CFG_MODE: data = {28'd0, bank.scan.flush_slow, bank.scan.mode};
      CFG_SCAN: data = {8'd0, bank.scan.fill, 3'd0, bank.scan.chain_length};
      CFG_TIMING:
      data = {
        8'd0, bank.scan.quiesce_limit, 4'd0, bank.scan.group_gap, 4'd0, bank.scan.dead_cycles
      };
      CFG_LBIST: data = WORD'(bank.scan.lbist_seeds);
      default: begin
        for (int unsigned i = 0; i < SEEDS; i++) begin
          if (addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i)) data = bank.seed[i][31:0];
          if (addr == CFG_SEED_BASE + CFG_ADDR_WIDTH'(2 * i + 1)) data = bank.seed[i][63:32];
          if (addr == CFG_COUNT_BASE + CFG_ADDR_WIDTH'(i)) data = WORD'(bank.count[i]);
          if (addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i)) data = bank.signature[i][31:0];
          if (addr == CFG_SIGNATURE_BASE + CFG_ADDR_WIDTH'(2 * i + 1))
            data = bank.signature[i][63:32];
        end
        for (int unsigned w = 0; w < MASK_WORDS; w++) begin
          if (addr == CFG_LBIST_MASK_BASE + CFG_ADDR_WIDTH'(w)) data = bank.mask[w*WORD+:WORD];
        end
      end
    endcase
    return data;
  endfunction

  // banks and locks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < BANKS; b++) bank_q[b] <= BANK_RESET;
      locked_q <= '0;
      write_refused_o <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (write_valid_i[b] && !locked_q[b] && !lock_i[b]) begin
          bank_q[b] <= write_word(bank_q[b], write_addr_i[b], write_data_i[b]);
        end
      end
      // the lock arrives one cycle after acceptance, so it refuses at once
      write_refused_o <= write_valid_i & (locked_q | lock_i);
      locked_q <= (unlock_i ? '0 : locked_q) | lock_i;
    end
  end

  // seed-table check of the locked bank. A bank stays locked through the
  // flush before its commit, so these four stages have long settled when the
  // result is taken with the active copy.
  localparam int unsigned QUARTERS = (SEEDS + 3) / 4;
  localparam int unsigned QUARTER_WIDTH = SEED_COUNT_WIDTH + 2;
  localparam int unsigned TOTAL_WIDTH = QUARTER_WIDTH + $clog2(QUARTERS + 1);
  localparam logic [TOTAL_WIDTH-1:0] TOTAL_LIMIT = TOTAL_WIDTH'(1) << 20;

  logic table_bank;
  logic [SEEDS-1:0][SEED_COUNT_WIDTH-1:0] table_count_q;
  logic [SEEDS-1:0] table_zero_seed_q;
  logic table_seeds_ok_q;
  logic [QUARTERS-1:0][QUARTER_WIDTH-1:0] table_quarter_q;
  logic table_zero_q;
  logic table_shape_ok_q;
  logic [TOTAL_WIDTH-1:0] table_total_q;
  logic table_flags_ok_q;
  logic table_ok_q;

  assign table_bank = locked_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_count_q <= '0;
      table_zero_seed_q <= '0;
      table_seeds_ok_q <= 1'b0;
      table_quarter_q <= '0;
      table_zero_q <= 1'b0;
      table_shape_ok_q <= 1'b0;
      table_total_q <= '0;
      table_flags_ok_q <= 1'b0;
      table_ok_q <= 1'b0;
    end else begin
      // seeds in use
      for (int unsigned i = 0; i < SEEDS; i++) begin
        if (5'(i) < bank_q[table_bank].scan.lbist_seeds) begin
          table_count_q[i] <= bank_q[table_bank].count[i];
          table_zero_seed_q[i] <= (bank_q[table_bank].seed[i] == '0);
        end else begin
          table_count_q[i] <= '0;
          table_zero_seed_q[i] <= 1'b0;
        end
      end
      table_seeds_ok_q <= bank_q[table_bank].scan.lbist_seeds != '0 &&
          bank_q[table_bank].scan.lbist_seeds <= 5'(SEEDS);

      // count total in two adder levels per stage
      for (int unsigned q = 0; q < QUARTERS; q++) begin
        table_quarter_q[q] <= quarter_sum(table_count_q, q);
      end
      table_zero_q <= |table_zero_seed_q;
      table_shape_ok_q <= table_seeds_ok_q;

      table_total_q <= total_sum(table_quarter_q);
      table_flags_ok_q <= table_shape_ok_q && !table_zero_q;

      table_ok_q <= table_flags_ok_q && table_total_q != '0 && table_total_q <= TOTAL_LIMIT;
    end
  end

  // balanced pairs, two adder levels per stage
  function automatic logic [QUARTER_WIDTH-1:0] quarter_sum(
      logic [SEEDS-1:0][SEED_COUNT_WIDTH-1:0] counts, int unsigned quarter);
    logic [3:0][QUARTER_WIDTH-1:0] term;
    term = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      if (4 * quarter + i < SEEDS) term[i] = QUARTER_WIDTH'(counts[4*quarter+i]);
    end
    return (term[0] + term[1]) + (term[2] + term[3]);
  endfunction

  function automatic logic [TOTAL_WIDTH-1:0] total_sum(
      logic [QUARTERS-1:0][QUARTER_WIDTH-1:0] quarters);
    logic [3:0][TOTAL_WIDTH-1:0] term;
    term = '0;
    for (int unsigned q = 0; q < QUARTERS && q < 4; q++) term[q] = TOTAL_WIDTH'(quarters[q]);
    return (term[0] + term[1]) + (term[2] + term[3]);
  endfunction

  // active copy, loaded only at a commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= BANK_RESET;
      active_table_ok_q <= 1'b0;
    end else if (commit_i) begin
      active_q <= bank_q[commit_bank_i];
      active_table_ok_q <= table_ok_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_o <= '0;
    end else begin
      read_data_o <= read_word(bank_q[read_bank_i], read_addr_i);
    end
  end

  assign locked_o = locked_q;
  assign active_o = active_q.scan;

  // the entry flush runs at the rate of the bank it will commit
  for (genvar b = 0; b < BANKS; b++) begin : g_flush_slow
    assign bank_flush_slow_o[b] = bank_q[b].scan.flush_slow;
  end
  assign lbist_seed_o = active_q.seed;
  assign lbist_count_o = active_q.count;
  assign lbist_signature_o = active_q.signature;
  assign lbist_mask_o = active_q.mask;
  assign lbist_table_ok_o = active_table_ok_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // the active copy changes only at a commit, and then to the named bank
  active_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_i |=> $stable(active_q));

  active_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i |=> active_q == $past(
      commit_bank_i ? bank_q[1] : bank_q[0]
  ));

  // a locked bank keeps its contents
  for (genvar b = 0; b < BANKS; b++) begin : g_lock_check
    locked_bank_a :
    assert property (@(posedge clk) disable iff (!rst_n) locked_q[b] |=> $stable(bank_q[b]));
  end

  initial begin
    assert (SEEDS >= 1 && SEEDS <= 16)
    else $fatal(1, "the seed-table check sums at most 16 counts");
  end

  // the table check has settled on the committed bank
  localparam int unsigned TABLE_STAGES = 4;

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

  commit_unlocked_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_i && |lock_i));
`endif

endmodule
