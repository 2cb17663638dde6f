module bfs_solver_formal #(
    parameter int unsigned RS_T = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     start_i,
    input logic [2*RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] syndromes_i
);

  localparam bfs_pkg::cfg_t CFG = '{
      NUM_CHAINS: bfs_pkg::CFG_DEFAULT.NUM_CHAINS,
      NUM_CHANNELS: bfs_pkg::CFG_DEFAULT.NUM_CHANNELS,
      MAX_CHAIN_LEN: bfs_pkg::CFG_DEFAULT.MAX_CHAIN_LEN,
      RS_T: RS_T,
      CAPTURE_GROUPS: bfs_pkg::CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: bfs_pkg::CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: bfs_pkg::CFG_DEFAULT.FLUSH_VERIFY,
      GRANT_IDLE_LOG2: bfs_pkg::CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: bfs_pkg::CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: bfs_pkg::CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: bfs_pkg::CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: bfs_pkg::CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: bfs_pkg::CFG_DEFAULT.MBIST_BUS_STAGES,
      PUF_REPEAT: bfs_pkg::CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: bfs_pkg::CFG_DEFAULT.MEM_ADDR_BITS
  };
  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam int unsigned NUM_SYNDROMES = 2 * RS_T;
  localparam int unsigned LANES = RS_T + 1;
  localparam int unsigned STEP_LIMIT = 2 * RS_T;
  localparam int unsigned CYCLE_LIMIT = 5 * RS_T;
  localparam int unsigned COUNT_WIDTH = 8;

  // phase encoding of the solver, whose enum constants cannot be reached by name from here
  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_STEP = 2'd1;
  localparam logic [1:0] PHASE_UPDATE = 2'd2;
  localparam logic [1:0] PHASE_FINISH = 2'd3;

  typedef logic [LANES-1:0][WIDTH-1:0] lambda_t;

  logic                                 done;
  logic [            RS_T:0][WIDTH-1:0] lambda;
  logic [          RS_T-1:0][WIDTH-1:0] omega;
  logic [$clog2(RS_T+1)-1:0]            lambda_degree;
  logic                                 omega_below;

  bfs_rs_solver #(
      .CFG(CFG)
  ) u_solver (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (start_i),
      .syndromes_i    (syndromes_i),
      .done_o         (done),
      .lambda_o       (lambda),
      .omega_o        (omega),
      .lambda_degree_o(lambda_degree),
      .omega_below_o  (omega_below)
  );

  function automatic int degree_of(lambda_t poly);
    int degree;
    degree = -1;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (poly[lane] != '0) degree = lane;
    end
    return degree;
  endfunction

  // solver state
  logic idle;
  logic step;
  logic update;
  logic swap;
  logic finish;
  logic load;
  int   d1;
  int   d2;

  assign idle   = 2'(u_solver.phase_q) == PHASE_IDLE;
  assign step   = 2'(u_solver.phase_q) == PHASE_STEP;
  assign update = 2'(u_solver.phase_q) == PHASE_UPDATE;
  assign swap   = update && u_solver.swap_q;
  assign finish = 2'(u_solver.phase_q) == PHASE_FINISH;
  assign load   = idle && start_i && u_solver.iterate;
  assign d1     = int'(u_solver.d1_q);
  assign d2     = int'(u_solver.d2_q);

  // reset in the first cycle
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // a start only when the previous result is out
  logic                   waiting_q;
  logic [COUNT_WIDTH-1:0] elapsed_q;
  logic [COUNT_WIDTH-1:0] steps_q;

  always_comb begin
    if (rst_n) assume (!(start_i && waiting_q && !done));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      elapsed_q <= '0;
    end else if (start_i) begin
      waiting_q <= 1'b1;
      elapsed_q <= COUNT_WIDTH'(1);
    end else if (done) begin
      waiting_q <= 1'b0;
      elapsed_q <= '0;
    end else if (waiting_q && elapsed_q != '1) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_q <= '0;
    end else if (idle) begin
      steps_q <= '0;
    end else if (step && d1 >= int'(RS_T) && steps_q != '1) begin
      steps_q <= steps_q + 1'b1;
    end
  end

  // d1 history for the strict fall
  logic previous_step_q;
  int   previous_d1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_step_q <= 1'b0;
      previous_d1_q   <= 0;
    end else begin
      previous_step_q <= step;
      previous_d1_q   <= d1;
    end
  end

  // loop assertions at the top of each outer iteration
  always_comb begin
    if (rst_n && load) begin
      assert (int'(NUM_SYNDROMES) > int'(u_solver.lead_degree) && int'(u_solver.lead_degree) >= int'(RS_T));
    end
    if (rst_n && swap) begin
      assert (d2 > d1 && d1 >= int'(RS_T));
      assert (degree_of(u_solver.lambda1_q) == int'(NUM_SYNDROMES) - d2);
      assert (degree_of(u_solver.lambda1_q) > degree_of(u_solver.lambda2_q));
    end
  end

  // after each update deg lambda1 = 2T - d2 > deg lambda2
  logic previous_update_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_update_q <= 1'b0;
    end else begin
      previous_update_q <= update || load;
    end
  end

  always_comb begin
    if (rst_n && previous_update_q) begin
      assert (degree_of(u_solver.lambda1_q) == int'(NUM_SYNDROMES) - d2);
      assert (degree_of(u_solver.lambda1_q) > degree_of(u_solver.lambda2_q));
    end
  end

  // the returned lambda is not zero
  always_comb begin
    if (rst_n && finish) assert (degree_of(u_solver.lambda1_q) >= 0);
  end

  // d1 strictly falls at each step
  always_comb begin
    if (rst_n && previous_step_q) assert (d1 < previous_d1_q);
  end

  // iteration and cycle bounds
  always_comb begin
    if (rst_n) begin
      assert (int'(steps_q) <= int'(STEP_LIMIT));
      assert (!waiting_q || done || int'(elapsed_q) < int'(CYCLE_LIMIT));
    end
  end

endmodule
