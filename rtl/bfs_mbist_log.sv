module bfs_mbist_log
  import bfs_pkg::*;
#(
    parameter cfg_t CFG   = CFG_DEFAULT,
    parameter type  ret_t = bfs_pkg::mbist_ret_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear_i,
    // command loaded into the command flop this cycle
    input  logic                                    issue_read_i,
    input  mbist_log_t                              issue_i,
    // memories whose fails count, and their returns one cycle after the port
    input  logic       [              MAX_MEMS-1:0] mask_i,
    input  ret_t       [          CFG.NUM_MEMS-1:0] ret_i,
    // results
    output logic       [              MAX_MEMS-1:0] fail_o,
    output mbist_log_t [     MBIST_LOG_ENTRIES-1:0] log_o,
    output logic       [ MBIST_LOG_COUNT_WIDTH-1:0] log_count_o,
    output logic       [MBIST_FAIL_COUNT_WIDTH-1:0] fail_count_o
);

  localparam int unsigned NUM_MEMS = CFG.NUM_MEMS;
  // the descriptor of a command sits at LINE_LAST when its registered return arrives
  localparam int unsigned LINE_LAST = mbist_fail_latency(CFG) + 1;
  localparam int unsigned COUNT_WIDTH = $clog2(MAX_MEMS + 1);
  localparam int unsigned LOG_SUM_WIDTH = MBIST_LOG_COUNT_WIDTH + 1;
  localparam logic [MBIST_LOG_COUNT_WIDTH-1:0] LOG_FULL = MBIST_LOG_COUNT_WIDTH'(MBIST_LOG_ENTRIES);

  typedef struct packed {
    logic read;
    mbist_log_t entry;
  } descriptor_t;

  // command descriptors, one stage per cycle since the command flop
  descriptor_t [LINE_LAST:0] line_q;

  // fails of one return cycle, ranked by memory
  logic [MAX_MEMS-1:0] fail_q;
  logic [MAX_MEMS-1:0][COUNT_WIDTH-1:0] rank_q;
  logic [COUNT_WIDTH-1:0] total_q;
  logic [MAX_MEMS-1:0][MEM_BIT_INDEX_WIDTH-1:0] bit_index_q;
  logic [MAX_MEMS-1:0] multi_q;
  mbist_log_t entry_q;

  mbist_log_t [MBIST_LOG_ENTRIES-1:0] log_q;
  logic [MBIST_LOG_COUNT_WIDTH-1:0] log_count_q;
  logic [MBIST_FAIL_COUNT_WIDTH-1:0] fail_count_q;

  logic [MAX_MEMS-1:0] ret_fail;
  logic [MAX_MEMS-1:0] fail;
  logic [MAX_MEMS-1:0][COUNT_WIDTH-1:0] rank;
  logic [COUNT_WIDTH-1:0] total;
  logic [LOG_SUM_WIDTH-1:0] log_sum;
  logic [MBIST_FAIL_COUNT_WIDTH:0] count_sum;

  always_comb begin
    ret_fail = '0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) ret_fail[m] = ret_i[m].fail;
  end

  assign fail = line_q[LINE_LAST].read ? ret_fail & mask_i : '0;

  // rank of each fail among the fails of lower memories
  always_comb begin
    rank  = '0;
    total = '0;
    for (int unsigned m = 0; m < MAX_MEMS; m++) begin
      rank[m] = total;
      total   = total + COUNT_WIDTH'(fail[m]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (clear_i) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[LINE_LAST-1:0], descriptor_t'{read: issue_read_i, entry: issue_i}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= '0;
      rank_q <= '0;
      total_q <= '0;
      bit_index_q <= '0;
      multi_q <= '0;
      entry_q <= '0;
    end else begin
      fail_q  <= clear_i ? '0 : fail;
      rank_q  <= rank;
      total_q <= clear_i ? '0 : total;
      entry_q <= line_q[LINE_LAST].entry;
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        bit_index_q[m] <= ret_i[m].bit_index;
        multi_q[m] <= ret_i[m].multi;
      end
    end
  end

  // log and count
  assign log_sum = LOG_SUM_WIDTH'(log_count_q) + LOG_SUM_WIDTH'(total_q);
  assign count_sum = (MBIST_FAIL_COUNT_WIDTH + 1)'(fail_count_q) + (MBIST_FAIL_COUNT_WIDTH + 1)'(total_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= '0;
      log_count_q <= '0;
      fail_count_q <= '0;
    end else if (clear_i) begin
      log_q <= '0;
      log_count_q <= '0;
      fail_count_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        for (int unsigned e = 0; e < MBIST_LOG_ENTRIES; e++) begin
          if (fail_q[m] && LOG_SUM_WIDTH'(log_count_q) + LOG_SUM_WIDTH'(rank_q[m]) == LOG_SUM_WIDTH'(e)) begin
            log_q[e] <= entry_q;
            log_q[e].memory <= MBIST_MEMORY_INDEX_WIDTH'(m);
            log_q[e].bit_index <= bit_index_q[m];
            log_q[e].multi <= multi_q[m];
          end
        end
      end
      log_count_q <= (log_sum > LOG_SUM_WIDTH'(LOG_FULL)) ? LOG_FULL : log_sum[MBIST_LOG_COUNT_WIDTH-1:0];
      fail_count_q <= count_sum[MBIST_FAIL_COUNT_WIDTH] ? '1 : count_sum[MBIST_FAIL_COUNT_WIDTH-1:0];
    end
  end

  assign fail_o = fail_q;
  assign log_o = log_q;
  assign log_count_o = log_count_q;
  assign fail_count_o = fail_count_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (NUM_MEMS >= 1 && NUM_MEMS <= MAX_MEMS)
    else $fatal(1, "NUM_MEMS must lie in 1 to 8");
    assert (MBIST_LOG_ENTRIES == 8)
    else $fatal(1, "the log count field holds 0 to 8");
  end

  log_never_past_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) log_count_q <= LOG_FULL);

  full_log_stays_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_count_q == LOG_FULL && !clear_i |=> $stable(
      log_q
  ));

  log_count_follows_fails_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_count_q < LOG_FULL && !clear_i |=> log_count_q == $past(
      log_count_q
  ) + $past(
      total_q
  ) || log_count_q == LOG_FULL);

  fail_count_saturates_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_count_q == '1 && !clear_i |=> fail_count_q == '1);

  // a fail with no read behind it means the return latency differs from the specified one
  fail_matches_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(ret_fail & mask_i) |-> line_q[LINE_LAST].read);

  cp_log_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      !clear_i && log_count_q < LOG_FULL && log_sum >= LOG_SUM_WIDTH'(LOG_FULL));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
