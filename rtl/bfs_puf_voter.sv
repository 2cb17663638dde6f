module bfs_puf_voter #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear_i,
    input  logic                               vote_valid_i,
    input  logic                               last_copy_i,
    input  logic                               last_word_i,
    input  logic [bfs_pkg::PUF_DATA_WIDTH-1:0] puf_i,
    input  logic [bfs_pkg::PUF_DATA_WIDTH-1:0] offset_i,
    output logic [bfs_pkg::PUF_DATA_WIDTH-1:0] helper_o,
    output logic                               byte_valid_o,
    output logic [      bfs_pkg::GF_WIDTH-1:0] byte_o
);

  import bfs_pkg::*;

  localparam int unsigned WIDTH = PUF_DATA_WIDTH;
  localparam int unsigned WORD_BYTES = WIDTH / GF_WIDTH;
  localparam int unsigned RECORD_BYTES = record_bytes(CFG);
  localparam int unsigned RECORD_WORDS = record_words(CFG);
  localparam int unsigned LAST_WORD_BYTES = RECORD_BYTES - WORD_BYTES * (RECORD_WORDS - 1);
  localparam int unsigned MAJORITY = (CFG.PUF_REPEAT + 1) / 2;
  localparam int unsigned LEFT_WIDTH = unsigned'($clog2(WORD_BYTES + 1));

  typedef logic [PUF_VOTE_WIDTH-1:0] count_t;

  count_t [     WIDTH-1:0] count_q;
  count_t [     WIDTH-1:0] total;
  logic   [     WIDTH-1:0] majority;
  logic   [     WIDTH-1:0] one_vote;
  logic   [     WIDTH-1:0] word_q;
  logic   [LEFT_WIDTH-1:0] left_q;
  logic                    byte_valid_q;
  logic   [  GF_WIDTH-1:0] byte_q;
  logic                    decide;

  // copy XOR: p' ^ h when voting, c ^ p when enrolling
  assign helper_o = puf_i ^ offset_i;

  assign decide   = vote_valid_i && last_copy_i;

  always_comb begin
    for (int unsigned b = 0; b < WIDTH; b++) begin
      total[b]    = count_q[b] + count_t'(helper_o[b]);
      majority[b] = total[b] >= count_t'(MAJORITY);
      one_vote[b] = total[b] == count_t'(MAJORITY) || total[b] == count_t'(MAJORITY - 1);
    end
  end

  // per-bit counters, back to zero once the word is decided
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear_i || decide) begin
      count_q <= '0;
    end else if (vote_valid_i) begin
      count_q <= total;
    end
  end

  // voted word out as bytes, most significant first, pad bytes of the last word dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q       <= '0;
      left_q       <= '0;
      byte_valid_q <= 1'b0;
      byte_q       <= '0;
    end else if (clear_i) begin
      word_q       <= '0;
      left_q       <= '0;
      byte_valid_q <= 1'b0;
      byte_q       <= '0;
    end else begin
      byte_valid_q <= left_q != '0;
      byte_q       <= left_q != '0 ? word_q[WIDTH-1-:GF_WIDTH] : '0;
      if (decide) begin
        word_q <= majority;
        left_q <= last_word_i ? LEFT_WIDTH'(LAST_WORD_BYTES) : LEFT_WIDTH'(WORD_BYTES);
      end else if (left_q != '0) begin
        word_q <= left_q == LEFT_WIDTH'(1) ? '0 : word_q << GF_WIDTH;
        left_q <= left_q - 1'b1;
      end
    end
  end

  assign byte_valid_o = byte_valid_q;
  assign byte_o       = byte_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (CFG.PUF_REPEAT % 2 == 1 && CFG.PUF_REPEAT <= PUF_REPEAT_MAX)
    else $fatal(1, "PUF_REPEAT must be odd and at most PUF_REPEAT_MAX");
    // the bytes of one word leave before the next word can be decided
    assert (CFG.PUF_REPEAT > WORD_BYTES)
    else $fatal(1, "PUF_REPEAT must exceed the bytes of a word");
  end

  logic [PUF_VOTE_WIDTH-1:0] copies_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copies_q <= '0;
    else if (clear_i || decide) copies_q <= '0;
    else if (vote_valid_i) copies_q <= copies_q + 1'b1;
  end

  decide_on_last_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vote_valid_i && !clear_i |-> last_copy_i == (copies_q == PUF_VOTE_WIDTH'(CFG.PUF_REPEAT - 1)))
  else $error("a word was decided on another copy than the last");

  counter_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vote_valid_i |-> count_q[0] < count_t'(CFG.PUF_REPEAT));

  no_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> left_q <= LEFT_WIDTH'(1))
  else $error("a word was decided before the bytes of the previous one had left");

  idle_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_q == '0 |-> word_q == '0 && (byte_valid_q || byte_q == '0));

  cp_majority_one_vote :
  cover property (@(posedge clk) disable iff (!rst_n) decide && |one_vote);

  cp_majority_unanimous :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && (total[0] == '0 || total[0] == count_t'(CFG.PUF_REPEAT)));

  cp_cleared_mid_word :
  cover property (@(posedge clk) disable iff (!rst_n) clear_i && copies_q != '0);
`else
  logic unused_one_vote;
  assign unused_one_vote = ^one_vote;
`endif

endmodule
