module bfs_rs_decoder #(
    parameter bfs_pkg::cfg_t CFG   = bfs_pkg::CFG_DEFAULT,
    parameter type           tag_t = logic
) (
    input logic clk,
    input logic rst_n,
    // record bytes, first to last, with the tag of their record
    input logic start_i,
    input logic byte_valid_i,
    input logic [bfs_pkg::GF_WIDTH-1:0] byte_i,
    input logic last_i,
    input tag_t tag_i,
    // error values of each group of the record under search
    output logic error_valid_o,
    output logic [$clog2(
bfs_pkg::record_bytes(CFG)/bfs_pkg::RS_CHIEN_POSITIONS+1
)-1:0] error_group_o,
    output logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] error_o,
    output tag_t error_tag_o,
    // one cycle after the last group
    output logic verdict_valid_o,
    output tag_t verdict_tag_o,
    output logic verdict_failed_o,
    output logic [$clog2(CFG.RS_T+1)-1:0] verdict_corrected_o
);

  import bfs_pkg::*;

  localparam int unsigned RECORD_BYTES = record_bytes(CFG);
  localparam int unsigned NUM_SYNDROMES = 2 * CFG.RS_T;
  localparam int unsigned DEGREE_WIDTH = unsigned'($clog2(CFG.RS_T + 1));
  localparam int unsigned GROUP_WIDTH = unsigned'($clog2(RECORD_BYTES / RS_CHIEN_POSITIONS + 1));

  logic [     NUM_SYNDROMES-1:0][GF_WIDTH-1:0] syndromes;
  logic                                        syndromes_done;
  logic                                        solver_done;
  logic [            CFG.RS_T:0][GF_WIDTH-1:0] lambda;
  logic [          CFG.RS_T-1:0][GF_WIDTH-1:0] omega;
  logic [      DEGREE_WIDTH-1:0]               lambda_degree;
  logic                                        omega_below;
  logic                                        search_valid;
  logic [       GROUP_WIDTH-1:0]               search_group;
  logic                                        search_last;
  logic [RS_CHIEN_POSITIONS-1:0]               roots;
  logic [RS_CHIEN_POSITIONS-1:0][GF_WIDTH-1:0] omega_values;
  logic [RS_CHIEN_POSITIONS-1:0][GF_WIDTH-1:0] odd_values;
  logic                                        decision_valid;
  logic                                        correctable;
  tag_t                                        syndrome_tag_q;
  tag_t                                        solver_tag_q;
  tag_t                                        search_tag_q;
  logic [      DEGREE_WIDTH-1:0]               search_degree_q;
  logic                                        verdict_valid_q;
  tag_t                                        verdict_tag_q;
  logic                                        verdict_failed_q;
  logic [      DEGREE_WIDTH-1:0]               verdict_corrected_q;

  bfs_rs_syndrome #(
      .CFG(CFG)
  ) u_syndrome (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (start_i),
      .byte_valid_i(byte_valid_i),
      .byte_i      (byte_i),
      .last_i      (last_i),
      .syndromes_o (syndromes),
      .done_o      (syndromes_done)
  );

  // syndromes of the next record accumulate while this one is solved and searched
  bfs_rs_solver #(
      .CFG(CFG)
  ) u_solver (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (syndromes_done),
      .syndromes_i    (syndromes),
      .done_o         (solver_done),
      .lambda_o       (lambda),
      .omega_o        (omega),
      .lambda_degree_o(lambda_degree),
      .omega_below_o  (omega_below)
  );

  bfs_rs_chien #(
      .CFG(CFG)
  ) u_chien (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (solver_done),
      .lambda_i     (lambda),
      .omega_i      (omega),
      .valid_o      (search_valid),
      .group_o      (search_group),
      .last_o       (search_last),
      .root_o       (roots),
      .omega_value_o(omega_values),
      .odd_value_o  (odd_values)
  );

  bfs_rs_forney #(
      .CFG(CFG)
  ) u_forney (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_i         (solver_done),
      .lambda_degree_i (lambda_degree),
      .omega_below_i   (omega_below),
      .valid_i         (search_valid),
      .group_i         (search_group),
      .last_i          (search_last),
      .root_i          (roots),
      .omega_value_i   (omega_values),
      .odd_value_i     (odd_values),
      .error_valid_o   (error_valid_o),
      .error_group_o   (error_group_o),
      .error_o         (error_o),
      .decision_valid_o(decision_valid),
      .correctable_o   (correctable)
  );

  // record tag through the decoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome_tag_q  <= '0;
      solver_tag_q    <= '0;
      search_tag_q    <= '0;
      search_degree_q <= '0;
    end else begin
      if (byte_valid_i && last_i) begin
        syndrome_tag_q <= tag_i;
      end
      if (syndromes_done) begin
        solver_tag_q <= syndrome_tag_q;
      end
      if (solver_done) begin
        search_tag_q    <= solver_tag_q;
        search_degree_q <= lambda_degree;
      end
    end
  end

  // a correctable record has exactly deg lambda error positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q     <= 1'b0;
      verdict_tag_q       <= '0;
      verdict_failed_q    <= 1'b0;
      verdict_corrected_q <= '0;
    end else begin
      verdict_valid_q <= decision_valid;
      if (decision_valid) begin
        verdict_tag_q       <= search_tag_q;
        verdict_failed_q    <= !correctable;
        verdict_corrected_q <= correctable ? search_degree_q : '0;
      end
    end
  end

  assign error_tag_o         = search_tag_q;
  assign verdict_valid_o     = verdict_valid_q;
  assign verdict_tag_o       = verdict_tag_q;
  assign verdict_failed_o    = verdict_failed_q;
  assign verdict_corrected_o = verdict_corrected_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  tag_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) byte_valid_i && last_i |-> !$isunknown(
      tag_i
  ));

  verdict_after_search_a :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid_q |-> $past(error_valid_o))
  else $error("verdict without its last error group");
`endif

endmodule
