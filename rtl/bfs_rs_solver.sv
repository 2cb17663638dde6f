module bfs_rs_solver #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 start_i,
    input  logic [        2*CFG.RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] syndromes_i,
    output logic                                                 done_o,
    output logic [            CFG.RS_T:0][bfs_pkg::GF_WIDTH-1:0] lambda_o,
    output logic [          CFG.RS_T-1:0][bfs_pkg::GF_WIDTH-1:0] omega_o,
    output logic [$clog2(CFG.RS_T+1)-1:0]                        lambda_degree_o,
    output logic                                                 omega_below_o
);

  localparam int unsigned WIDTH = bfs_pkg::GF_WIDTH;
  localparam int unsigned T = CFG.RS_T;
  localparam int unsigned NUM_SYNDROMES = 2 * T;
  localparam int unsigned LANES = T + 1;
  localparam int unsigned DISTANCE_WIDTH = unsigned'($clog2(NUM_SYNDROMES + 1));
  localparam int unsigned DEGREE_WIDTH = unsigned'($clog2(T + 1));
  // d1 + d2 starts at most at 4T - 1, swaps keep it and every step lowers it by one.
  // It is at least 2T - 1 once d1 < T, so at most 2T decrements reach the solution.
  localparam int unsigned STEP_LIMIT = 2 * T;
  // load, 2T - 1 steps each with an update, T omega steps and the finish cycle
  localparam int unsigned CYCLE_LIMIT = 5 * T;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_STEP,
    PHASE_UPDATE,
    PHASE_FINISH
  } phase_e;

  phase_e                                 phase_q;
  logic   [ NUM_SYNDROMES-1:0][WIDTH-1:0] syndrome_q;
  logic   [         LANES-1:0][WIDTH-1:0] lambda1_q;
  logic   [         LANES-1:0][WIDTH-1:0] lambda2_q;
  logic   [             T-1:0][WIDTH-1:0] omega_q;
  logic   [DISTANCE_WIDTH-1:0]            d1_q;
  logic   [DISTANCE_WIDTH-1:0]            d2_q;
  logic   [         WIDTH-1:0]            kappa_q;
  logic                                   done_q;
  logic   [  DEGREE_WIDTH-1:0]            degree_q;
  logic                                   below_q;
  logic   [DISTANCE_WIDTH-1:0]            lead_degree;
  logic   [         WIDTH-1:0]            lead_value;
  logic                                   lead_found;
  logic                                   iterate;
  logic   [ NUM_SYNDROMES-1:0]            position_q;
  logic                                   swap_q;
  logic   [         LANES-1:0]            shift_q;
  logic   [DISTANCE_WIDTH-1:0]            d1_step;
  logic   [DISTANCE_WIDTH-1:0]            distance;
  logic   [         WIDTH-1:0]            lead_inverse;
  logic   [         WIDTH-1:0]            inverse;
  logic   [         LANES-1:0][WIDTH-1:0] product;
  logic   [         LANES-1:0][WIDTH-1:0] product_shifted;
  logic   [         WIDTH-1:0]            kappa;
  logic   [  DEGREE_WIDTH-1:0]            lambda_degree;
  logic                                   omega_below;

  // highest non-zero syndrome gives deg b(x) and lcf b(x)
  always_comb begin
    lead_degree = '0;
    lead_value  = '0;
    lead_found  = 1'b0;
    for (int unsigned l = 0; l < NUM_SYNDROMES; l++) begin
      if (syndromes_i[l] != '0) begin
        lead_degree = DISTANCE_WIDTH'(l);
        lead_value  = syndromes_i[l];
        lead_found  = 1'b1;
      end
    end
  end

  // deg b(x) < d returns lambda = 1 at once
  assign iterate  = lead_found && (lead_degree >= DISTANCE_WIDTH'(T));

  // position_q is d1 - 1 one-hot, so the syndrome a lane takes needs no subtract or compare.
  // The swap and the one-hot shift of the update are registered during the step before it.
  assign d1_step  = d1_q - 1'b1;
  assign distance = (d1_step < d2_q) ? d2_q - d1_step : d1_step - d2_q;

  // Lambda2 is held scaled so that its kappa is one, which leaves one product per lane
  // for each update. The scale is the inverse of kappa1 when the two are swapped.
  // The load has its own table to keep the syndrome input off the lane paths.
  bfs_gf_inv u_lead_inverse (
      .value_i  (lead_value),
      .inverse_o(lead_inverse)
  );

  bfs_gf_inv u_inverse (
      .value_i  (kappa_q),
      .inverse_o(inverse)
  );

  // Reverse Berlekamp-Massey Decoding (Yu and Loeliger, ISIT 2013), section III, stepwise
  // form with m(x) = x^2T, b(x) = S(x) and d = T on T + 1 multiply-accumulate lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [WIDTH-1:0] factor;
    logic [WIDTH-1:0] operand;

    always_comb begin
      factor  = '0;
      operand = '0;
      if (phase_q == PHASE_STEP) begin
        for (int unsigned l = 0; l + lane < NUM_SYNDROMES; l++) begin
          factor = factor | (syndrome_q[l] & {WIDTH{position_q[l+lane]}});
        end
        operand = lambda1_q[lane];
      end else if (phase_q == PHASE_UPDATE && swap_q) begin
        factor  = inverse;
        operand = lambda1_q[lane];
      end else if (phase_q == PHASE_UPDATE) begin
        factor = kappa_q;
        for (int unsigned s = 0; s <= lane; s++) begin
          operand = operand | (lambda2_q[lane-s] & {WIDTH{shift_q[s]}});
        end
      end
    end

    bfs_gf_mul u_multiply (
        .a_i      (factor),
        .b_i      (operand),
        .product_o(product[lane])
    );

    always_comb begin
      product_shifted[lane] = '0;
      for (int unsigned s = 0; s <= lane; s++) begin
        product_shifted[lane] = product_shifted[lane] | (product[lane-s] & {WIDTH{shift_q[s]}});
      end
    end
  end

  // kappa1 is the coefficient of x^d1 in b(x) lambda1(x) mod x^2T
  always_comb begin
    kappa = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      kappa = kappa ^ product[lane];
    end
  end

  // result degrees
  always_comb begin
    lambda_degree = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lambda1_q[lane] != '0) begin
        lambda_degree = DEGREE_WIDTH'(lane);
      end
    end
    omega_below = 1'b1;
    for (int unsigned k = 0; k < T; k++) begin
      if (omega_q[k] != '0 && DEGREE_WIDTH'(k) >= lambda_degree) begin
        omega_below = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q    <= PHASE_IDLE;
      syndrome_q <= '0;
      lambda1_q  <= '0;
      lambda2_q  <= '0;
      omega_q    <= '0;
      d1_q       <= '0;
      d2_q       <= '0;
      position_q <= '0;
      swap_q     <= 1'b0;
      shift_q    <= '0;
      kappa_q    <= '0;
      done_q     <= 1'b0;
      degree_q   <= '0;
      below_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (phase_q)
        PHASE_IDLE: begin
          if (start_i) begin
            syndrome_q <= syndromes_i;
            lambda2_q  <= '0;
            if (iterate) begin
              // first update from lambda1 = 0 and d1 = deg m(x) gives x^(2T - deg b)
              for (int unsigned lane = 0; lane < LANES; lane++) begin
                lambda1_q[lane] <= WIDTH'(DISTANCE_WIDTH'(lane) == DISTANCE_WIDTH'(NUM_SYNDROMES) - lead_degree);
              end
              lambda2_q[0] <= lead_inverse;
              d1_q         <= DISTANCE_WIDTH'(NUM_SYNDROMES);
              d2_q         <= lead_degree;
              position_q   <= NUM_SYNDROMES'(1) << (NUM_SYNDROMES - 1);
            end else begin
              lambda1_q    <= '0;
              lambda1_q[0] <= WIDTH'(1);
              d1_q         <= DISTANCE_WIDTH'(T);
              d2_q         <= '0;
              position_q   <= NUM_SYNDROMES'(1) << (T - 1);
            end
            phase_q <= PHASE_STEP;
          end
        end

        PHASE_STEP: begin
          d1_q       <= d1_step;
          position_q <= position_q >> 1;
          kappa_q    <= kappa;
          swap_q     <= d1_step < d2_q;
          for (int unsigned shift = 0; shift < LANES; shift++) begin
            shift_q[shift] <= distance == DISTANCE_WIDTH'(shift);
          end
          if (|position_q[T-1:0]) begin
            // lambda1 is final, the remaining coefficients are omega
            for (int unsigned k = 0; k < T; k++) begin
              if (position_q[k]) begin
                omega_q[k] <= kappa;
              end
            end
            phase_q <= position_q[0] ? PHASE_FINISH : PHASE_STEP;
          end else if (kappa != '0) begin
            phase_q <= PHASE_UPDATE;
          end
        end

        PHASE_UPDATE: begin
          if (swap_q) begin
            for (int unsigned lane = 0; lane < LANES; lane++) begin
              lambda1_q[lane] <= lambda2_q[lane] ^ product_shifted[lane];
            end
            lambda2_q <= product;
            d1_q      <= d2_q;
            d2_q      <= d1_q;
            for (int unsigned l = 0; l < NUM_SYNDROMES; l++) begin
              position_q[l] <= d2_q == DISTANCE_WIDTH'(l + 1);
            end
          end else begin
            for (int unsigned lane = 0; lane < LANES; lane++) begin
              lambda1_q[lane] <= lambda1_q[lane] ^ product[lane];
            end
          end
          phase_q <= PHASE_STEP;
        end

        PHASE_FINISH: begin
          degree_q <= lambda_degree;
          below_q  <= omega_below;
          done_q   <= 1'b1;
          phase_q  <= PHASE_IDLE;
        end

        // every encoding of phase_q is a listed phase
        // verilator coverage_off
        default: phase_q <= PHASE_IDLE;
        // verilator coverage_on
      endcase
    end
  end
  assign done_o          = done_q;
  assign lambda_o        = lambda1_q;
  assign omega_o         = omega_q;
  assign lambda_degree_o = degree_q;
  assign omega_below_o   = below_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  function automatic logic [WIDTH-1:0] gf_multiply(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b);
    logic [WIDTH-1:0] sum;
    logic [WIDTH-1:0] shifted;
    sum     = '0;
    shifted = a;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (b[i]) sum = sum ^ shifted;
      shifted = {shifted[WIDTH-2:0], 1'b0} ^ (bfs_pkg::GF_POLY[WIDTH-1:0] & {WIDTH{shifted[WIDTH-1]}});
    end
    return sum;
  endfunction

  function automatic int degree_of(logic [LANES-1:0][WIDTH-1:0] poly);
    int degree;
    degree = -1;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (poly[lane] != '0) degree = lane;
    end
    return degree;
  endfunction

  // deg(b(x) lambda(x) mod x^2T)
  function automatic int remainder_degree(logic [NUM_SYNDROMES-1:0][WIDTH-1:0] b,
                                          logic [LANES-1:0][WIDTH-1:0] poly);
    int degree;
    logic [WIDTH-1:0] coefficient;
    degree = -1;
    for (int l = 0; l < int'(NUM_SYNDROMES); l++) begin
      coefficient = '0;
      for (int lane = 0; lane < int'(LANES) && lane <= l; lane++) begin
        coefficient = coefficient ^ gf_multiply(b[l-lane], poly[lane]);
      end
      if (coefficient != '0) degree = l;
    end
    return degree;
  endfunction

  // state at the top of each outer iteration: after the load, and after each swap
  logic outer_top;
  int   top_d1;
  int   top_d2;
  int   top_degree1;
  int   top_degree2;
  int   steps_q;
  int   cycles_q;

  always_comb begin
    outer_top   = 1'b0;
    top_d1      = 0;
    top_d2      = 0;
    top_degree1 = 0;
    top_degree2 = 0;
    if (phase_q == PHASE_IDLE && start_i && iterate) begin
      outer_top   = 1'b1;
      top_d1      = int'(NUM_SYNDROMES);
      top_d2      = int'(lead_degree);
      top_degree1 = -1;
      top_degree2 = 0;
    end else if (phase_q == PHASE_UPDATE && swap_q) begin
      outer_top   = 1'b1;
      top_d1      = int'(d2_q);
      top_d2      = int'(d1_q);
      top_degree1 = degree_of(lambda2_q);
      top_degree2 = degree_of(lambda1_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_q  <= 0;
      cycles_q <= 0;
    end else if (phase_q == PHASE_IDLE) begin
      steps_q  <= 0;
      cycles_q <= start_i ? 1 : 0;
    end else begin
      cycles_q <= cycles_q + 1;
      if (phase_q == PHASE_STEP && d1_q >= DISTANCE_WIDTH'(T)) begin
        steps_q <= steps_q + 1;
      end
    end
  end

  initial begin
    assert (CYCLE_LIMIT < bfs_pkg::RECORD_DATA_BYTES + NUM_SYNDROMES)
    else $fatal(1, "the solver must finish within the byte time of one record");
  end

  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> phase_q == PHASE_IDLE)
  else $error("solver started while busy");

  // loop assertions of the same paper, section VI, d1 > d2 >= d
  outer_distance_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   outer_top |-> top_d1 > top_d2 && top_d2 >= int'(T))
  else $error("outer iteration without d1 > d2 >= d");

  // deg lambda2 = 2T - d1 > deg lambda1
  outer_degree_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   outer_top |-> top_degree2 == int'(NUM_SYNDROMES) - top_d1 && top_degree2 > top_degree1)
  else $error("outer iteration without deg lambda2 = 2T - d1 > deg lambda1");

  // every update leaves deg(b lambda1 mod x^2T) below d1, with deg lambda1 = 2T - d2 > deg lambda2
  update_remainder_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   phase_q == PHASE_UPDATE || (phase_q == PHASE_IDLE && start_i && iterate) |=>
                   remainder_degree(
      syndrome_q, lambda1_q
  ) < int'(d1_q) && degree_of(
      lambda1_q
  ) == int'(NUM_SYNDROMES) - int'(d2_q) && degree_of(
      lambda1_q
  ) > degree_of(
      lambda2_q
  ))
  else $error("update did not lower the remainder degree below d1");

  step_position_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   phase_q == PHASE_STEP |-> d1_q != '0 && position_q == NUM_SYNDROMES'(1) << (d1_q - 1'b1))
  else $error("step position does not match d1");

  // d1 strictly falls at each step
  d1_falls_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == PHASE_STEP |=> d1_q < $past(d1_q))
  else $error("d1 did not fall");

  step_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) steps_q <= int'(STEP_LIMIT))
  else $error("solver took more than %0d steps", STEP_LIMIT);

  cycle_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q != PHASE_IDLE |-> cycles_q < int'(CYCLE_LIMIT))
  else $error("solver busy for more than %0d cycles", CYCLE_LIMIT);

  // the key equation holds for the returned lambda
  key_equation_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == PHASE_FINISH |-> remainder_degree(
      syndrome_q, lambda1_q
  ) < int'(T) && degree_of(
      lambda1_q
  ) >= 0)
  else $error("solver returned without deg(b lambda mod x^2T) < d");
`endif

endmodule
