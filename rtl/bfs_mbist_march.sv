module bfs_mbist_march
  import bfs_pkg::*;
#(
    parameter type element_t = bfs_pkg::mbist_element_t
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // one-cycle pulses
    input  logic                                              start_i,
    input  logic                                              stop_i,
    // held from start_i to the last operation
    input  mbist_algorithm_e                                  algorithm_i,
    input  element_t          [           MBIST_ELEMENTS-1:0] table_i,
    input  logic              [MBIST_ELEMENT_COUNT_WIDTH-1:0] element_count_i,
    input  logic              [        MBIST_BACKGROUNDS-1:0] backgrounds_i,
    input  logic              [    MBIST_ADDR_BITS_WIDTH-1:0] addr_bits_i,
    // operation of this cycle
    output logic                                              valid_o,
    output march_op_e                                         op_o,
    output logic              [           MEM_ADDR_WIDTH-1:0] addr_o,
    output mbist_background_e                                 background_o,
    output logic              [MBIST_ELEMENT_INDEX_WIDTH-1:0] element_o,
    output logic              [     MBIST_OP_INDEX_WIDTH-1:0] operation_o,
    output logic                                              element_end_o,
    output logic                                              last_o
);

  localparam int unsigned INDEX_WIDTH = $clog2(MBIST_ELEMENTS);
  localparam int unsigned OP_WIDTH = $clog2(MBIST_ELEMENT_OPS);
  localparam int unsigned OP_ENTRIES = 2 ** OP_WIDTH;
  localparam int unsigned RANGE_WIDTH = MEM_ADDR_WIDTH + 1;
  localparam int unsigned BACKGROUND_POSITION_WIDTH = MBIST_BACKGROUND_INDEX_WIDTH + 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PREP,
    ST_RUN
  } state_e;

  typedef march_op_e [OP_ENTRIES-1:0] op_table_t;

  // an element as the sequencer walks it
  typedef struct packed {
    march_op_e [MBIST_ELEMENT_OPS-1:0] ops;
    logic down;
    logic [OP_WIDTH-1:0] last_op;
  } plan_t;

  function automatic plan_t make_element(logic down, logic [MBIST_OP_COUNT_WIDTH-1:0] count,
                                         march_op_e op0, march_op_e op1, march_op_e op2,
                                         march_op_e op3, march_op_e op4);
    plan_t plan;
    plan.ops = {MARCH_W0, op4, op3, op2, op1, op0};
    plan.down = down;
    plan.last_op = count - MBIST_OP_COUNT_WIDTH'(1);
    return plan;
  endfunction

  // algorithm rom
  function automatic plan_t builtin_element(mbist_algorithm_e algorithm,
                                            logic [INDEX_WIDTH-1:0] index);
    plan_t element;
    element = make_element(1'b0, 3'd1, MARCH_W0, MARCH_W0, MARCH_W0, MARCH_W0, MARCH_W0);
    case (algorithm)
      ALGO_MATS_PLUS:
      case (index)
        3'd1: element = make_element(1'b0, 3'd2, MARCH_R0, MARCH_W1, MARCH_W0, MARCH_W0, MARCH_W0);
        3'd2: element = make_element(1'b1, 3'd2, MARCH_R1, MARCH_W0, MARCH_W0, MARCH_W0, MARCH_W0);
        default: ;
      endcase
      ALGO_MARCH_C_MINUS:
      case (index)
        3'd1: element = make_element(1'b0, 3'd2, MARCH_R0, MARCH_W1, MARCH_W0, MARCH_W0, MARCH_W0);
        3'd2: element = make_element(1'b0, 3'd2, MARCH_R1, MARCH_W0, MARCH_W0, MARCH_W0, MARCH_W0);
        3'd3: element = make_element(1'b1, 3'd2, MARCH_R0, MARCH_W1, MARCH_W0, MARCH_W0, MARCH_W0);
        3'd4: element = make_element(1'b1, 3'd2, MARCH_R1, MARCH_W0, MARCH_W0, MARCH_W0, MARCH_W0);
        3'd5: element = make_element(1'b0, 3'd1, MARCH_R0, MARCH_W0, MARCH_W0, MARCH_W0, MARCH_W0);
        default: ;
      endcase
      default:
      case (index)
        3'd1: element = make_element(1'b0, 3'd5, MARCH_R0, MARCH_R0, MARCH_W0, MARCH_R0, MARCH_W1);
        3'd2: element = make_element(1'b0, 3'd5, MARCH_R1, MARCH_R1, MARCH_W1, MARCH_R1, MARCH_W0);
        3'd3: element = make_element(1'b1, 3'd5, MARCH_R0, MARCH_R0, MARCH_W0, MARCH_R0, MARCH_W1);
        3'd4: element = make_element(1'b1, 3'd5, MARCH_R1, MARCH_R1, MARCH_W1, MARCH_R1, MARCH_W0);
        3'd5: element = make_element(1'b0, 3'd1, MARCH_R0, MARCH_W0, MARCH_W0, MARCH_W0, MARCH_W0);
        default: ;
      endcase
    endcase
    return element;
  endfunction

  // counts outside 1 to 6 and 1 to 8 are refused at commit, and the start asserts it
  function automatic plan_t make_plan(march_op_e [MBIST_ELEMENT_OPS-1:0] ops, logic down,
                                      logic [MBIST_OP_COUNT_WIDTH-1:0] count);
    plan_t plan;
    plan.ops = ops;
    plan.down = down;
    plan.last_op = count - MBIST_OP_COUNT_WIDTH'(1);
    return plan;
  endfunction

  function automatic logic [INDEX_WIDTH-1:0] last_element(
      mbist_algorithm_e algorithm, logic [MBIST_ELEMENT_COUNT_WIDTH-1:0] count);
    logic [INDEX_WIDTH-1:0] last;
    last = INDEX_WIDTH'(5);
    if (algorithm == ALGO_MATS_PLUS) last = INDEX_WIDTH'(2);
    if (algorithm == ALGO_PROGRAMMED) last = INDEX_WIDTH'(count - MBIST_ELEMENT_COUNT_WIDTH'(1));
    return last;
  endfunction

  // lowest background of the mask at or above a position, 4 when there is none
  function automatic logic [BACKGROUND_POSITION_WIDTH-1:0] background_from(
      logic [MBIST_BACKGROUNDS-1:0] mask, logic [BACKGROUND_POSITION_WIDTH-1:0] from);
    logic [MBIST_BACKGROUNDS-1:0] above;
    logic [BACKGROUND_POSITION_WIDTH-1:0] position;
    above = mask & ({MBIST_BACKGROUNDS{1'b1}} << from);
    casez (above)
      4'b???1: position = 3'd0;
      4'b??10: position = 3'd1;
      4'b?100: position = 3'd2;
      4'b1000: position = 3'd3;
      default: position = 3'd4;
    endcase
    return position;
  endfunction

  state_e state_q;
  mbist_algorithm_e algorithm_q;
  logic [MBIST_BACKGROUNDS-1:0] backgrounds_q;
  logic [INDEX_WIDTH-1:0] last_element_q;
  logic [MEM_ADDR_WIDTH-1:0] range_q;
  logic [MEM_ADDR_WIDTH-1:0] penultimate_q;
  logic [MEM_ADDR_WIDTH-1:0] count_q;
  logic count_last_q;
  logic [OP_WIDTH-1:0] op_q;
  logic op_last_q;
  logic [INDEX_WIDTH-1:0] element_q;
  logic element_last_q;
  logic [MBIST_BACKGROUND_INDEX_WIDTH-1:0] background_q;
  logic [MBIST_BACKGROUND_INDEX_WIDTH-1:0] background_next_q;
  logic background_last_q;
  plan_t current_q;
  plan_t next_q;
  plan_t first_q;
  op_table_t op_table;

  logic running;
  logic element_end;
  plan_t start_plan;
  plan_t next_plan;
  plan_t first_plan;
  logic [MBIST_BACKGROUND_INDEX_WIDTH-1:0] background_first;
  logic [BACKGROUND_POSITION_WIDTH-1:0] background_after;

  // The table is an argument, not a read of the port, so that an event-driven simulator
  // re-evaluates the plans when it changes.
  function automatic plan_t plan_at(mbist_algorithm_e algorithm, logic [INDEX_WIDTH-1:0] index,
                                    element_t [MBIST_ELEMENTS-1:0] elements);
    plan_t plan;
    plan = builtin_element(algorithm, index);
    if (algorithm == ALGO_PROGRAMMED) begin
      plan = make_plan(elements[index].ops, elements[index].down, elements[index].op_count);
    end
    return plan;
  endfunction

  assign start_plan = plan_at(algorithm_i, '0, table_i);
  assign next_plan = plan_at(algorithm_q, element_q + 1'b1, table_i);
  assign first_plan = plan_at(algorithm_q, '0, table_i);
  assign running = (state_q == ST_RUN);
  assign element_end = running && op_last_q && count_last_q;
  assign background_first = MBIST_BACKGROUND_INDEX_WIDTH'(background_from(backgrounds_i, '0));
  assign background_after = background_from(
      backgrounds_q, BACKGROUND_POSITION_WIDTH'(background_q) + BACKGROUND_POSITION_WIDTH'(1)
  );

  // Flags and descriptors for the next element and background are refreshed every cycle from
  // registered state. They lag a change by one cycle, which is harmless because an element lasts
  // at least 64 cycles before they are used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      penultimate_q <= '0;
      next_q <= '0;
      first_q <= '0;
      element_last_q <= 1'b0;
      background_next_q <= '0;
      background_last_q <= 1'b0;
    end else begin
      penultimate_q <= {range_q[MEM_ADDR_WIDTH-1:1], 1'b0};
      next_q <= next_plan;
      first_q <= first_plan;
      element_last_q <= (element_q == last_element_q);
      background_next_q <= background_after[MBIST_BACKGROUND_INDEX_WIDTH-1:0];
      background_last_q <= background_after[MBIST_BACKGROUND_INDEX_WIDTH];
    end
  end

  // element, address and operation counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      algorithm_q <= ALGO_MATS_PLUS;
      backgrounds_q <= '0;
      last_element_q <= '0;
      range_q <= '0;
      count_q <= '0;
      count_last_q <= 1'b0;
      op_q <= '0;
      op_last_q <= 1'b0;
      element_q <= '0;
      background_q <= '0;
      current_q <= '0;
    end else if (stop_i) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_PREP;
            algorithm_q <= algorithm_i;
            backgrounds_q <= backgrounds_i;
            last_element_q <= last_element(algorithm_i, element_count_i);
            range_q <= MEM_ADDR_WIDTH'((RANGE_WIDTH'(1) << addr_bits_i) - RANGE_WIDTH'(1));
            count_q <= '0;
            count_last_q <= 1'b0;
            op_q <= '0;
            element_q <= '0;
            background_q <= background_first;
            current_q <= start_plan;
            op_last_q <= (start_plan.last_op == '0);
          end
        end

        ST_PREP: state_q <= ST_RUN;

        ST_RUN: begin
          if (!op_last_q) begin
            op_q <= op_q + 1'b1;
            op_last_q <= (op_q + 1'b1 == current_q.last_op);
          end else if (!count_last_q) begin
            op_q <= '0;
            op_last_q <= (current_q.last_op == '0);
            count_q <= count_q + 1'b1;
            count_last_q <= (count_q == penultimate_q);
          end else begin
            op_q <= '0;
            count_q <= '0;
            count_last_q <= 1'b0;
            if (!element_last_q) begin
              element_q <= element_q + 1'b1;
              current_q <= next_q;
              op_last_q <= (next_q.last_op == '0);
            end else if (!background_last_q) begin
              element_q <= '0;
              background_q <= background_next_q;
              current_q <= first_q;
              op_last_q <= (first_q.last_op == '0);
            end else begin
              state_q <= ST_IDLE;
            end
          end
        end

        // state_q is reset to a listed state and only loaded with listed states
        // verilator coverage_off
        default: state_q <= ST_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  logic unused_table;
  assign unused_table = ^table_i;

  assign valid_o = running;
  // op_q never passes the last operation. The read still covers every value of op_q, with the
  // first operation repeated past the end, because each synthesis run builds a read past the end
  // of ops differently, and the equivalence proof of the routed netlist then stays open.
  assign op_table = op_table_t'({
    {(OP_ENTRIES - MBIST_ELEMENT_OPS) {current_q.ops[0]}}, current_q.ops
  });
  assign op_o = op_table[op_q];
  assign addr_o = count_q ^ (current_q.down ? range_q : '0);
  assign background_o = mbist_background_e'(background_q);
  assign element_o = element_q;
  assign operation_o = op_q;
  assign element_end_o = element_end;
  assign last_o = element_end && element_last_q && background_last_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (MBIST_ELEMENTS == 8 && MBIST_ELEMENT_OPS == 6)
    else $fatal(1, "element and operation indices are three bits");
    assert (MBIST_BACKGROUNDS == 4)
    else $fatal(1, "the background search covers four backgrounds");
  end

  // the commit refuses every table that fails this check, so no test reaches its refusal arms
  // verilator coverage_off
  function automatic logic table_valid(element_t [MBIST_ELEMENTS-1:0] elements,
                                       logic [MBIST_ELEMENT_COUNT_WIDTH-1:0] count);
    logic valid;
    valid = count >= MBIST_ELEMENT_COUNT_WIDTH'(1) && count <= MBIST_ELEMENT_COUNT_WIDTH'(MBIST_ELEMENTS);
    for (int unsigned e = 0; e < MBIST_ELEMENTS; e++) begin
      if (MBIST_ELEMENT_COUNT_WIDTH'(e) < count) begin
        if (elements[e].op_count == '0 || elements[e].op_count > MBIST_OP_COUNT_WIDTH'(MBIST_ELEMENT_OPS))
          valid = 1'b0;
      end
    end
    for (int unsigned k = 0; k < MBIST_ELEMENT_OPS; k++) begin
      if (MBIST_OP_COUNT_WIDTH'(k) < elements[0].op_count && elements[0].ops[k] inside {MARCH_R0, MARCH_R1})
        valid = 1'b0;
    end
    return valid;
  endfunction
  // verilator coverage_on

  programmed_table_checked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_i && algorithm_i == ALGO_PROGRAMMED |-> table_valid(
      table_i, element_count_i
  ));

  address_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> (count_q & ~range_q) == '0);

  address_last_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> count_last_q == (count_q == range_q));

  address_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && op_last_q && !count_last_q && !stop_i |=> count_q == $past(
      count_q
  ) + 1'b1);

  address_held_within_operations_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !op_last_q && !stop_i |=> count_q == $past(
      count_q
  ));

  element_starts_at_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_PREP || element_end && !last_o) && !stop_i |=> count_q == '0 && op_q == '0);

  operation_last_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> op_last_q == (op_q == current_q.last_op));

  element_last_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      element_end |-> element_last_q == (element_q == last_element_q));

  background_in_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> backgrounds_q[background_q]);

  background_last_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      element_end && element_last_q |-> background_last_q == background_after[MBIST_BACKGROUND_INDEX_WIDTH]);

  // position within the element, counted apart from the address counter
  logic [MEM_ADDR_WIDTH-1:0] position_q;
  logic first_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q   <= '0;
      first_done_q <= 1'b0;
    end else if (stop_i || !running) begin
      position_q <= '0;
      if (start_i) first_done_q <= 1'b0;
    end else if (element_end) begin
      position_q <= '0;
      if (element_q == '0) first_done_q <= 1'b1;
    end else if (op_q == current_q.last_op) begin
      position_q <= position_q + 1'b1;
    end
  end

  // each address of the range once per element, in the element's direction
  address_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> position_q <= range_q &&
      addr_o == (current_q.down ? range_q - position_q : position_q));

  element_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> element_end == (op_q == current_q.last_op && position_q == range_q));

  read_after_first_element_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && op_o inside {MARCH_R0, MARCH_R1} |-> first_done_q);

  start_only_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state_q == ST_IDLE);

  // a background run completes
  cp_background_solid :
  cover property (@(posedge clk) disable iff (!rst_n)
      element_end && element_last_q && background_q == BG_SOLID);
  cp_background_checker :
  cover property (@(posedge clk) disable iff (!rst_n)
      element_end && element_last_q && background_q == BG_CHECKER);
  cp_background_row_stripe :
  cover property (@(posedge clk) disable iff (!rst_n)
      element_end && element_last_q && background_q == BG_ROW_STRIPE);
  cp_background_column_stripe :
  cover property (@(posedge clk) disable iff (!rst_n)
      element_end && element_last_q && background_q == BG_COLUMN_STRIPE);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
