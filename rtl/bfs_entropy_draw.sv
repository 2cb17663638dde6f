module bfs_entropy_draw #(
    parameter int unsigned WORDS    = 4,
    // 1: the repetition test starts again with every draw, and its failure ends the draw
    parameter bit          PER_DRAW = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // request_i asks for words from the next cycle on, and draw_i is high in every cycle of the
    // draw. cancel_i drops the draw, and a failure in the same cycle raises no alarm.
    input  logic                              request_i,
    input  logic                              draw_i,
    input  logic                              cancel_i,
    input  logic                              entropy_valid_i,
    output logic                              entropy_ready_o,
    input  logic [bfs_pkg::ENTROPY_WIDTH-1:0] entropy_data_i,
    output logic                              take_o,
    output logic [         $clog2(WORDS)-1:0] index_o,
    output logic                              last_o,
    output logic                              failed_o,
    output logic                              alarm_o
);

  import bfs_pkg::*;

  localparam int unsigned INDEX_WIDTH = unsigned'($clog2(WORDS));
  localparam int unsigned REPEAT_ALARM_RUN = 4;
  localparam int unsigned RUN_WIDTH = unsigned'($clog2(REPEAT_ALARM_RUN + 1));

  logic                     ready_q;
  logic [  INDEX_WIDTH-1:0] index_q;
  logic [ENTROPY_WIDTH-1:0] last_word_q;
  logic                     have_word_q;
  logic [    RUN_WIDTH-1:0] run_q;
  logic                     alarm_q;
  logic                     take;
  logic                     repeated;
  logic                     keep;
  logic                     restart;

  // repetition test against the word kept before
  assign take = entropy_valid_i && ready_q;
  assign repeated = have_word_q && entropy_data_i == last_word_q;
  assign keep = take && !repeated;
  assign last_o = keep && index_q == INDEX_WIDTH'(WORDS - 1);
  assign failed_o = take && repeated && run_q == RUN_WIDTH'(REPEAT_ALARM_RUN - 1);
  assign restart = !draw_i || cancel_i || (PER_DRAW && failed_o);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      index_q <= '0;
    end else begin
      ready_q <= request_i && !last_o;
      if (restart) begin
        index_q <= '0;
      end else if (keep) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // the run saturates, because a nonce draw goes on after its alarm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q <= '0;
      have_word_q <= 1'b0;
      run_q       <= '0;
    end else if (PER_DRAW && restart) begin
      last_word_q <= '0;
      have_word_q <= 1'b0;
      run_q       <= '0;
    end else if (take) begin
      if (repeated) begin
        if (run_q != RUN_WIDTH'(REPEAT_ALARM_RUN)) begin
          run_q <= run_q + 1'b1;
        end
      end else begin
        last_word_q <= entropy_data_i;
        have_word_q <= 1'b1;
        run_q       <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_q <= 1'b0;
    end else if (failed_o && !cancel_i) begin
      alarm_q <= 1'b1;
    end
  end

  assign entropy_ready_o = ready_q;
  assign take_o = take;
  assign index_o = index_q;
  assign alarm_o = alarm_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ready_in_draw_a :
  assert property (@(posedge clk) disable iff (!rst_n) entropy_ready_o |-> draw_i)
  else $error("entropy drawn outside a draw");

  // a word of a secret draw is not left behind once its draw has ended
  if (PER_DRAW) begin : g_per_draw
    history_cleared_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !draw_i || cancel_i || failed_o |=> last_word_q == '0 && !have_word_q && run_q == '0)
    else $error("entropy word kept after its draw ended");
  end
`endif

endmodule
