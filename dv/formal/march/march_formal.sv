module bfs_march_formal (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    start_i,
    input logic                                                    stop_i,
    input bfs_pkg::mbist_algorithm_e                               algorithm_i,
    input bfs_pkg::mbist_element_t [bfs_pkg::MBIST_ELEMENTS-1:0] table_i,
    input logic                    [                          3:0] element_count_i,
    input logic                    [                          3:0] backgrounds_i,
    input logic                    [                          4:0] addr_bits_i
);

  import bfs_pkg::*;

  localparam int unsigned ADDR_WIDTH = MEM_ADDR_WIDTH;

  // ranges of 64 and 128 words, or of 4 and 8 for the short traces of the cover task
`ifdef REACH
  localparam logic [4:0] SMALL_BITS = 5'd2;
`else
  localparam logic [4:0] SMALL_BITS = 5'd6;
`endif

  typedef logic [ADDR_WIDTH-1:0] address_t;

  logic valid;
  march_op_e op;
  address_t addr;
  mbist_background_e background;
  logic [2:0] element_index;
  logic [2:0] operation_index;
  logic element_end;
  logic last;

  bfs_mbist_march u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (start_i),
      .stop_i         (stop_i),
      .algorithm_i    (algorithm_i),
      .table_i        (table_i),
      .element_count_i(element_count_i),
      .backgrounds_i  (backgrounds_i),
      .addr_bits_i    (addr_bits_i),
      .valid_o        (valid),
      .op_o           (op),
      .addr_o         (addr),
      .background_o   (background),
      .element_o      (element_index),
      .operation_o    (operation_index),
      .element_end_o  (element_end),
      .last_o         (last)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // algorithms as the specification lists them
  function automatic logic [2:0] last_element(mbist_algorithm_e algorithm, logic [3:0] count);
    case (algorithm)
      ALGO_MATS_PLUS: return 3'd2;
      ALGO_PROGRAMMED: return 3'(count - 4'd1);
      default: return 3'd5;
    endcase
  endfunction

  function automatic mbist_element_t builtin(mbist_algorithm_e algorithm, logic [2:0] index);
    mbist_element_t element;
    element = '0;
    element.op_count = 3'd1;
    case (algorithm)
      ALGO_MATS_PLUS: begin
        if (index == 3'd1) element = '{op_count: 3'd2, ops: {8'h0, MARCH_W1, MARCH_R0}, default: '0};
        if (index == 3'd2) begin
          element = '{op_count: 3'd2, down: 1'b1, ops: {8'h0, MARCH_W0, MARCH_R1}, default: '0};
        end
      end
      ALGO_MARCH_C_MINUS: begin
        if (index == 3'd1) element = '{op_count: 3'd2, ops: {8'h0, MARCH_W1, MARCH_R0}, default: '0};
        if (index == 3'd2) element = '{op_count: 3'd2, ops: {8'h0, MARCH_W0, MARCH_R1}, default: '0};
        if (index == 3'd3) begin
          element = '{op_count: 3'd2, down: 1'b1, ops: {8'h0, MARCH_W1, MARCH_R0}, default: '0};
        end
        if (index == 3'd4) begin
          element = '{op_count: 3'd2, down: 1'b1, ops: {8'h0, MARCH_W0, MARCH_R1}, default: '0};
        end
        if (index == 3'd5) element = '{op_count: 3'd1, ops: {10'h0, MARCH_R0}, default: '0};
      end
      default: begin
        if (index == 3'd1) begin
          element = '{op_count: 3'd5,
                      ops: {2'h0, MARCH_W1, MARCH_R0, MARCH_W0, MARCH_R0, MARCH_R0},
                      default: '0};
        end
        if (index == 3'd2) begin
          element = '{op_count: 3'd5,
                      ops: {2'h0, MARCH_W0, MARCH_R1, MARCH_W1, MARCH_R1, MARCH_R1},
                      default: '0};
        end
        if (index == 3'd3) begin
          element = '{op_count: 3'd5, down: 1'b1,
                      ops: {2'h0, MARCH_W1, MARCH_R0, MARCH_W0, MARCH_R0, MARCH_R0},
                      default: '0};
        end
        if (index == 3'd4) begin
          element = '{op_count: 3'd5, down: 1'b1,
                      ops: {2'h0, MARCH_W0, MARCH_R1, MARCH_W1, MARCH_R1, MARCH_R1},
                      default: '0};
        end
        if (index == 3'd5) element = '{op_count: 3'd1, ops: {10'h0, MARCH_R0}, default: '0};
      end
    endcase
    return element;
  endfunction

  // the commit check of a programmed table
  function automatic logic table_valid(mbist_element_t [MBIST_ELEMENTS-1:0] elements,
                                       logic [3:0] count);
    logic valid;
    valid = count >= 4'd1 && count <= 4'(MBIST_ELEMENTS);
    for (int unsigned e = 0; e < MBIST_ELEMENTS; e++) begin
      if (4'(e) < count && (elements[e].op_count == 3'd0 || elements[e].op_count > 3'd6)) begin
        valid = 1'b0;
      end
    end
    for (int unsigned k = 0; k < MBIST_ELEMENT_OPS; k++) begin
      if (3'(k) < elements[0].op_count && elements[0].ops[k] inside {MARCH_R0, MARCH_R1}) begin
        valid = 1'b0;
      end
    end
    return valid;
  endfunction

  // the engine starts a run only while the sequencer is idle, never with a stop, with the
  // settings of its session and a table that passed the
  // commit check, and the active table holds until the run ends
  mbist_algorithm_e algorithm_q;
  logic [3:0] count_q;
  address_t range_q;
  mbist_element_t [MBIST_ELEMENTS-1:0] table_q;
  logic running_q;

  always_comb begin
    if (initialized && rst_n) begin
      if (start_i) begin
        assume (!running_q && !stop_i && backgrounds_i != '0);
        assume (addr_bits_i == SMALL_BITS || addr_bits_i == SMALL_BITS + 5'd1);
        if (algorithm_i == ALGO_PROGRAMMED) assume (table_valid(table_i, element_count_i));
      end
      if (running_q) assume (table_i == table_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      algorithm_q <= ALGO_MATS_PLUS;
      count_q <= '0;
      range_q <= '0;
      table_q <= '0;
      running_q <= 1'b0;
    end else begin
      table_q <= table_i;
      if (start_i) begin
        algorithm_q <= algorithm_i;
        count_q <= element_count_i;
        range_q <= address_t'((17'd1 << addr_bits_i) - 17'd1);
        running_q <= 1'b1;
      end else if (stop_i || last) begin
        running_q <= 1'b0;
      end
    end
  end

  // the element, address and operation each operation should carry
  logic [2:0] element_q;
  address_t position_q;
  logic [2:0] operation_q;
  logic first_written_q;

  mbist_element_t element;
  address_t expected_addr;
  march_op_e expected_op;
  logic operation_last;
  logic address_last;

  assign element = algorithm_q == ALGO_PROGRAMMED ? table_i[element_q] :
      builtin(algorithm_q, element_q);
  assign expected_addr = element.down ? range_q - position_q : position_q;
  assign expected_op = element.ops[operation_q];
  assign operation_last = operation_q == element.op_count - 3'd1;
  assign address_last = position_q == range_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_q <= '0;
      position_q <= '0;
      operation_q <= '0;
      first_written_q <= 1'b0;
    end else if (start_i) begin
      element_q <= '0;
      position_q <= '0;
      operation_q <= '0;
      first_written_q <= 1'b0;
    end else if (valid && !stop_i) begin
      position_q  <= operation_last ? position_q + 1'b1 : position_q;
      operation_q <= operation_last ? '0 : operation_q + 1'b1;
      if (element_end) begin
        position_q <= '0;
        element_q <= element_q == last_element(algorithm_q, count_q) ? '0 : element_q + 1'b1;
        if (element_q == '0) first_written_q <= 1'b1;
      end
    end
  end

  // each address of the range once per element, in the element's direction, with the
  // element's operations in order
  address_order_a :
  assert property (@(posedge clk) !rst_n || !valid ||
                   (addr == expected_addr && position_q <= range_q && op == expected_op &&
                    element_index == element_q));

  // an element ends exactly at its last operation on the last address of the range
  element_complete_a :
  assert property (@(posedge clk) !rst_n || !valid || element_end == (operation_last && address_last));

  // no read before the first element of the run has written the whole range
  read_after_first_element_a :
  assert property (@(posedge clk) !rst_n || !valid || !(op inside {MARCH_R0, MARCH_R1}) ||
                   first_written_q);

  // helper invariants for the induction: the sequencer's registers follow the run as the
  // checks above count it
  function automatic logic plan_matches(logic [3+2*MBIST_ELEMENT_OPS:0] plan,
                                        mbist_element_t expected);
    logic same;
    same = plan[3] == expected.down && plan[2:0] == expected.op_count - 3'd1;
    for (int unsigned k = 0; k < MBIST_ELEMENT_OPS; k++) begin
      if (3'(k) < expected.op_count && plan[4+2*k+:2] != expected.ops[k]) same = 1'b0;
    end
    return same;
  endfunction

  logic preparing;
  logic sequencing;

  assign preparing  = u_dut.state_q == 2'd1;
  assign sequencing = u_dut.state_q == 2'd2;

  run_tracked_a :
  assert property (@(posedge clk) !rst_n || running_q == (preparing || sequencing));

  settings_tracked_a :
  assert property (@(posedge clk) !rst_n || !running_q ||
                   (u_dut.algorithm_q == algorithm_q && u_dut.range_q == range_q &&
                    (range_q == address_t'((1 << SMALL_BITS) - 1) ||
                     range_q == address_t'((2 << SMALL_BITS) - 1)) &&
                    u_dut.last_element_q == last_element(algorithm_q, count_q) &&
                    (algorithm_q != ALGO_PROGRAMMED || table_valid(table_q, count_q))));

  position_tracked_a :
  assert property (@(posedge clk) !rst_n || !running_q ||
                   (u_dut.count_q == position_q && 3'(u_dut.op_q) == operation_q &&
                    u_dut.element_q == element_q && plan_matches(u_dut.current_q, element) &&
                    position_q <= range_q && operation_q < element.op_count &&
                    element_q <= last_element(algorithm_q, count_q) &&
                    (!preparing || (position_q == '0 && operation_q == '0 && element_q == '0))));

  flags_tracked_a :
  assert property (@(posedge clk) !rst_n || !sequencing ||
                   (u_dut.count_last_q == address_last && u_dut.op_last_q == operation_last &&
                    u_dut.penultimate_q == range_q - 1'b1));

  first_element_a :
  assert property (@(posedge clk) !rst_n || first_written_q || element_q == '0);

`ifdef REACH
  always_ff @(posedge clk) begin
    if (rst_n && initialized) begin
      cover (valid && op == MARCH_R1 && algorithm_q == ALGO_MATS_PLUS && addr == range_q &&
             range_q == address_t'(7));
      cover (valid && op == MARCH_R0 && algorithm_q == ALGO_MARCH_SS && element_q == 3'd1 && operation_q == 3'd3);
      cover (element_end && element_q == 3'd1 && algorithm_q == ALGO_PROGRAMMED &&
             table_i[0].down && table_i[1].down && table_i[1].op_count == 3'd3);
      cover (last && u_dut.background_q == 2'd3);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{background, operation_index};

endmodule
