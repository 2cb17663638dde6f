module bfs_keystream #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT,
    parameter type rsp_t = bfs_pkg::aes_rsp_t,
    localparam int unsigned CONTROL_BITS = bfs_pkg::butterfly_bits(CFG)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // key lifetime
    input  logic              [bfs_pkg::KEY_WIDTH-1:0] session_key_i,
    input  logic                                       stage_i,
    input  logic                                       commit_i,
    input  logic                                       drop_i,
    input  logic                                       grant_i,
    input  logic                                       open_i,
    // engine through the arbiter
    output logic                                       aes_req_valid_o,
    input  logic                                       aes_req_ready_i,
    output bfs_pkg::aes_req_t                          aes_req_o,
    input  logic                                       aes_rsp_valid_i,
    input  rsp_t                                       aes_rsp_i,
    output logic              [bfs_pkg::KEY_WIDTH-1:0] key_o,
    // stream 0, one strobed tick at a time
    output logic                                       tick_valid_o,
    output logic              [2*CFG.NUM_CHANNELS-1:0] tick_bits_o,
    input  logic                                       tick_take_i,
    // stream 1, butterfly control of the current compressed pattern
    output logic              [      CONTROL_BITS-1:0] control_o,
    output logic                                       control_ready_o,
    input  logic                                       control_advance_i
);

  import bfs_pkg::*;

  localparam int unsigned TICK_BITS = 2 * CFG.NUM_CHANNELS;
  localparam int unsigned TICKS_PER_BLOCK = BLOCK_WIDTH / TICK_BITS;
  localparam int unsigned SUB_WIDTH = TICKS_PER_BLOCK > 1 ? $clog2(TICKS_PER_BLOCK) : 1;
  localparam logic [SUB_WIDTH-1:0] LAST_SUB = SUB_WIDTH'(TICKS_PER_BLOCK - 1);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned PTR_WIDTH = $clog2(FIFO_DEPTH);
  localparam int unsigned FILL_LEVEL_WIDTH = $clog2(FIFO_DEPTH + 2) + 1;
  localparam int unsigned CHUNK = (CONTROL_BITS % BLOCK_WIDTH == 0) ? BLOCK_WIDTH : BLOCK_WIDTH / 2;
  localparam int unsigned CHUNKS_PER_BLOCK = BLOCK_WIDTH / CHUNK;
  localparam int unsigned CONTROL_CHUNKS = CONTROL_BITS / CHUNK;
  localparam int unsigned CHUNK_COUNT_WIDTH = $clog2(CONTROL_CHUNKS + 4 * CHUNKS_PER_BLOCK + 1);
  localparam int unsigned STAGING_WIDTH = $clog2(CHUNKS_PER_BLOCK + 1);
  localparam int unsigned COUNTER_WIDTH = 64;
  localparam int unsigned COUNTER_LOW = 32;
  localparam int unsigned FLIGHT_DEPTH = 2;
  localparam int unsigned FLIGHT_WIDTH = $clog2(FLIGHT_DEPTH + 1);
  localparam int unsigned SLOT_WIDTH = $clog2(FLIGHT_DEPTH);

  // a running session keeps enough stream 0 blocks in hand to cover a refill
  // that waits behind a stream 1 block (two engine intervals and the latency,
  // 64 cycles) before the butterfly control may take the engine; until the
  // first tick one block is enough, so the first pattern's control is complete
  // early in a short flush
  localparam int unsigned REFILL_CYCLES = 64;
  localparam int unsigned BLOCK_CYCLES = TICKS_PER_BLOCK * CFG.SHIFT_DIV;
  localparam int unsigned RESERVE_BLOCKS = 1 + (REFILL_CYCLES + BLOCK_CYCLES - 1) / BLOCK_CYCLES;
  localparam logic [FILL_LEVEL_WIDTH-1:0] RESERVE_RUNNING =
      FILL_LEVEL_WIDTH'(RESERVE_BLOCKS < FIFO_DEPTH ? RESERVE_BLOCKS : FIFO_DEPTH);
  localparam logic [FILL_LEVEL_WIDTH-1:0] RESERVE_OPENING = FILL_LEVEL_WIDTH'(1);

  typedef logic [BLOCK_WIDTH-1:0] block_t;
  typedef logic [TICKS_PER_BLOCK-1:0][TICK_BITS-1:0] block_ticks_t;
  typedef logic [COUNTER_WIDTH-1:0] counter_t;

  // counter block n of stream s: byte 0 = s, bytes 8 to 15 = n big-endian
  function automatic block_t counter_block(logic stream, counter_t count);
    return {7'd0, stream, 56'd0, count};
  endfunction

  // key and lifetime
  logic [KEY_WIDTH-1:0] key_q;
  logic keyed_q;
  logic committed_q;
  logic started_q;
  logic drain_q;
  logic clear;
  logic load_key;

  // engine requests
  logic req_valid_q;
  logic req_stream_q;
  counter_t req_counter_q;
  counter_t counter_q[2];
  logic [1:0] carry_q;
  logic issue;
  logic raise;
  logic raise_stream;

  // blocks in flight, oldest in slot 0
  logic flight_stream_q[FLIGHT_DEPTH];
  logic [FLIGHT_WIDTH-1:0] flight_count_q;
  logic [FLIGHT_WIDTH-1:0] flight_count_d;
  logic [FLIGHT_WIDTH-1:0] flight_q[2];
  logic [SLOT_WIDTH-1:0] flight_slot;
  logic returned;
  logic return_stream;
  logic keep_block;

  // stream 0 fifo and tick register
  block_t fifo_q[FIFO_DEPTH];
  logic [PTR_WIDTH-1:0] write_ptr_q;
  logic [PTR_WIDTH-1:0] read_ptr_q;
  logic [PTR_WIDTH:0] fifo_count_q;
  logic [SUB_WIDTH-1:0] sub_q;
  logic [TICK_BITS-1:0] tick_bits_q;
  logic tick_valid_q;
  logic fifo_push;
  logic fifo_pop;
  logic tick_load;
  block_ticks_t head_block;
  logic [TICK_BITS-1:0] head_tick;
  logic [TICK_BITS-1:0] head_bits;
  logic [FILL_LEVEL_WIDTH-1:0] level0;
  logic want0;
  logic urgent0;

  // stream 1 staging, next and current control
  block_t staging_q;
  logic [STAGING_WIDTH-1:0] staging_chunks_q;
  logic [CONTROL_BITS-1:0] next_q;
  logic [CONTROL_BITS-1:0] current_q;
  logic [CHUNK_COUNT_WIDTH-1:0] next_chunks_q;
  logic [CHUNK_COUNT_WIDTH-1:0] have1;
  logic next_complete;
  logic chunk_move;
  block_t staging_shifted;
  logic want1;

  assign clear = (!grant_i && !open_i) || drop_i;
  assign load_key = stage_i && !keyed_q && !clear;

  // request choice
  assign level0 = FILL_LEVEL_WIDTH'(fifo_count_q) + FILL_LEVEL_WIDTH'(flight_q[0]) +
      FILL_LEVEL_WIDTH'(req_valid_q && !req_stream_q);
  assign have1 = next_chunks_q + CHUNK_COUNT_WIDTH'(staging_chunks_q) +
      CHUNK_COUNT_WIDTH'(CHUNKS_PER_BLOCK) *
      (CHUNK_COUNT_WIDTH'(flight_q[1]) + CHUNK_COUNT_WIDTH'(req_valid_q && req_stream_q));
  assign want0 = level0 < FILL_LEVEL_WIDTH'(FIFO_DEPTH);
  assign want1 = have1 < CHUNK_COUNT_WIDTH'(CONTROL_CHUNKS);
  assign urgent0 = level0 < (started_q ? RESERVE_RUNNING : RESERVE_OPENING);
  assign raise = keyed_q && !drain_q && !clear && !req_valid_q && carry_q == '0 && (want0 || want1);
  assign raise_stream = want1 && !(want0 && urgent0);

  assign issue = aes_req_valid_o && aes_req_ready_i;
  assign aes_req_valid_o = req_valid_q;
  assign aes_req_o = '{
          key_select: KEY_SESSION,
          block: counter_block(req_stream_q, req_counter_q)
      };

  // a stale request still leaves under the zero key, never under a new one
  assign key_o = drain_q ? '0 : key_q;

  // results
  assign returned = aes_rsp_valid_i;
  assign return_stream = flight_stream_q[0];
  assign keep_block = returned && !drain_q && !clear;

  // key, lifetime and requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= '0;
      keyed_q <= 1'b0;
      committed_q <= 1'b0;
      started_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_stream_q <= 1'b0;
      req_counter_q <= '0;
      counter_q[0] <= '0;
      counter_q[1] <= '0;
      carry_q <= '0;
    end else begin
      if (issue) begin
        req_valid_q   <= 1'b0;
        req_counter_q <= '0;
        req_stream_q  <= 1'b0;
      end

      if (clear) begin
        key_q <= '0;
        keyed_q <= 1'b0;
        committed_q <= 1'b0;
        started_q <= 1'b0;
        counter_q[0] <= '0;
        counter_q[1] <= '0;
        carry_q <= '0;
      end else begin
        if (load_key) begin
          key_q   <= session_key_i;
          keyed_q <= 1'b1;
        end
        if (commit_i && keyed_q) committed_q <= 1'b1;
        if (tick_take_i) started_q <= 1'b1;
        if (raise) begin
          req_valid_q   <= 1'b1;
          req_stream_q  <= raise_stream;
          req_counter_q <= counter_q[raise_stream];
        end

        // the counter moves when its block enters the engine, low half first
        // and the carry into the high half one cycle later; no request is
        // raised in between, and a stale request moves nothing
        for (int unsigned stream = 0; stream < 2; stream++) begin
          if (issue && !drain_q && req_stream_q == 1'(stream)) begin
            counter_q[stream][COUNTER_LOW-1:0] <= counter_q[stream][COUNTER_LOW-1:0] + 1'b1;
            carry_q[stream] <= &counter_q[stream][COUNTER_LOW-1:0];
          end else if (carry_q[stream]) begin
            // the carry needs 2^32 blocks under one key, which no simulation reaches
            // verilator coverage_block_off
            counter_q[stream][COUNTER_WIDTH-1:COUNTER_LOW] <=
                counter_q[stream][COUNTER_WIDTH-1:COUNTER_LOW] + 1'b1;
            carry_q[stream] <= 1'b0;
          end
        end
      end
    end
  end

  // blocks in flight and the drain after a clear
  always_comb begin
    flight_count_d = flight_count_q;
    if (issue) flight_count_d = flight_count_d + 1'b1;
    if (returned) flight_count_d = flight_count_d - 1'b1;
  end

  assign flight_slot = SLOT_WIDTH'(flight_count_q - FLIGHT_WIDTH'(returned));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < FLIGHT_DEPTH; slot++) flight_stream_q[slot] <= 1'b0;
      flight_count_q <= '0;
      flight_q[0] <= '0;
      flight_q[1] <= '0;
      drain_q <= 1'b0;
    end else begin
      if (returned) begin
        for (int unsigned slot = 0; slot + 1 < FLIGHT_DEPTH; slot++) begin
          flight_stream_q[slot] <= flight_stream_q[slot+1];
        end
        flight_stream_q[FLIGHT_DEPTH-1] <= 1'b0;
      end
      if (issue) flight_stream_q[flight_slot] <= req_stream_q;
      flight_count_q <= flight_count_d;
      for (int unsigned stream = 0; stream < 2; stream++) begin
        flight_q[stream] <= flight_q[stream] +
            FLIGHT_WIDTH'(issue && req_stream_q == 1'(stream)) -
            FLIGHT_WIDTH'(returned && return_stream == 1'(stream));
      end
      drain_q <= (clear || drain_q) && (flight_count_d != '0 || (req_valid_q && !issue));
    end
  end

  // stream 0 fifo
  assign fifo_push  = keep_block && !return_stream;
  assign tick_load  = (!tick_valid_q || tick_take_i) && fifo_count_q != '0;
  assign fifo_pop   = tick_load && sub_q == LAST_SUB;

  // bit i of a stream is bit 127 - (i mod 128) of its block
  assign head_block = block_ticks_t'(fifo_q[read_ptr_q]);
  assign head_tick  = head_block[LAST_SUB-sub_q];

  for (genvar index = 0; index < TICK_BITS; index++) begin : g_head
    assign head_bits[index] = head_tick[TICK_BITS-1-index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < FIFO_DEPTH; entry++) fifo_q[entry] <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      fifo_count_q <= '0;
      sub_q <= '0;
      tick_bits_q <= '0;
      tick_valid_q <= 1'b0;
    end else if (clear) begin
      for (int unsigned entry = 0; entry < FIFO_DEPTH; entry++) fifo_q[entry] <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      fifo_count_q <= '0;
      sub_q <= '0;
      tick_bits_q <= '0;
      tick_valid_q <= 1'b0;
    end else begin
      // a spent block is zeroed as it leaves
      if (fifo_pop) begin
        fifo_q[read_ptr_q] <= '0;
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (fifo_push) begin
        fifo_q[write_ptr_q] <= aes_rsp_i.block;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + (PTR_WIDTH + 1)'(fifo_push) - (PTR_WIDTH + 1)'(fifo_pop);

      if (tick_load) begin
        tick_bits_q <= head_bits;
        tick_valid_q <= 1'b1;
        sub_q <= fifo_pop ? '0 : sub_q + 1'b1;
      end else if (tick_take_i) begin
        tick_bits_q  <= '0;
        tick_valid_q <= 1'b0;
      end
    end
  end

  assign tick_valid_o = tick_valid_q && committed_q;
  assign tick_bits_o = tick_bits_q;

  // stream 1, one chunk a cycle from the staging register into the next control
  assign next_complete = next_chunks_q == CHUNK_COUNT_WIDTH'(CONTROL_CHUNKS);
  assign chunk_move = staging_chunks_q != '0 && !next_complete;

  if (CHUNK < BLOCK_WIDTH) begin : g_staging_shift
    assign staging_shifted = {staging_q[BLOCK_WIDTH-CHUNK-1:0], CHUNK'(0)};
  end else begin : g_staging_empty
    assign staging_shifted = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
      staging_chunks_q <= '0;
      next_q <= '0;
      next_chunks_q <= '0;
      current_q <= '0;
    end else if (clear) begin
      staging_q <= '0;
      staging_chunks_q <= '0;
      next_q <= '0;
      next_chunks_q <= '0;
      current_q <= '0;
    end else begin
      if (keep_block && return_stream) begin
        staging_q <= aes_rsp_i.block;
        staging_chunks_q <= STAGING_WIDTH'(CHUNKS_PER_BLOCK);
      end else if (chunk_move) begin
        staging_q <= staging_shifted;
        staging_chunks_q <= staging_chunks_q - 1'b1;
      end

      if (chunk_move) begin
        next_q <= {next_q[CONTROL_BITS-CHUNK-1:0], staging_q[BLOCK_WIDTH-1-:CHUNK]};
        next_chunks_q <= next_chunks_q + 1'b1;
      end else if (control_advance_i) begin
        current_q <= next_q;
        next_chunks_q <= '0;
      end
    end
  end

  // the first bit of the pattern's stream sits at the top of the register
  for (genvar index = 0; index < CONTROL_BITS; index++) begin : g_control
    assign control_o[index] = current_q[CONTROL_BITS-1-index];
  end

  assign control_ready_o = next_complete && committed_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  counter_t last_counter_q[2];
  logic seen_q[2];
  counter_t issued_q[2];
  logic issued_seen_q[2];
  counter_t pending_count[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_counter_q[0] <= '0;
      last_counter_q[1] <= '0;
      seen_q[0] <= 1'b0;
      seen_q[1] <= 1'b0;
    end else if (clear || load_key) begin
      seen_q[0] <= 1'b0;
      seen_q[1] <= 1'b0;
    end else if (raise) begin
      last_counter_q[raise_stream] <= counter_q[raise_stream];
      seen_q[raise_stream] <= 1'b1;
    end
  end

  // blocks that leave under the key, as the engine sees them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q[0] <= '0;
      issued_q[1] <= '0;
      issued_seen_q[0] <= 1'b0;
      issued_seen_q[1] <= 1'b0;
    end else if (clear || load_key) begin
      issued_seen_q[0] <= 1'b0;
      issued_seen_q[1] <= 1'b0;
    end else if (issue && !drain_q) begin
      issued_q[req_stream_q] <= req_counter_q;
      issued_seen_q[req_stream_q] <= 1'b1;
    end
  end

  logic fifo_zero;

  always_comb begin
    fifo_zero = 1'b1;
    for (int unsigned entry = 0; entry < FIFO_DEPTH; entry++) begin
      fifo_zero &= fifo_q[entry] == '0;
    end
  end

  for (genvar stream = 0; stream < 2; stream++) begin : g_pending
    assign pending_count[stream] = counter_q[stream] +
        (COUNTER_WIDTH'(carry_q[stream]) << COUNTER_LOW);
  end

  initial begin
    assert (BLOCK_WIDTH % TICK_BITS == 0)
    else $fatal(1, "a block must hold a whole number of ticks");
    assert (CONTROL_BITS % CHUNK == 0)
    else $fatal(1, "the butterfly control must be a whole number of 64-bit chunks");
  end

  // no counter value twice under one key
  counter_unique_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      raise && seen_q[raise_stream] |-> counter_q[raise_stream] > last_counter_q[raise_stream]);

  counter_issue_unique_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !drain_q && issued_seen_q[req_stream_q] |->
      req_counter_q > issued_q[req_stream_q]);

  // a raised request carries its stream's counter, and each counter with its carry lies
  // above the last block issued under the key
  request_counter_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_q && !drain_q |-> carry_q == '0 && req_counter_q == counter_q[req_stream_q]);

  counter_above_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      keyed_q && !drain_q && !clear |->
      (!issued_seen_q[0] || issued_q[0] < pending_count[0]) &&
      (!issued_seen_q[1] || issued_q[1] < pending_count[1]));

  request_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_req_valid_o && !aes_req_ready_i |=> aes_req_valid_o && $stable(
      aes_req_o
  ));

  flight_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !returned |-> flight_count_q < FLIGHT_WIDTH'(FLIGHT_DEPTH));

  result_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n) returned |-> flight_count_q != '0);

  flight_split_a :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q[0] + flight_q[1] == flight_count_q);

  // nothing under a new key before the stale blocks are back
  drain_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) drain_q |-> !raise && key_o == '0);

  fifo_push_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push |-> fifo_count_q < (PTR_WIDTH + 1)'(FIFO_DEPTH));

  fifo_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count_q != '0);

  fifo_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) level0 <= FILL_LEVEL_WIDTH'(FIFO_DEPTH));

  fifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q <= (PTR_WIDTH + 1)'(FIFO_DEPTH));

  tick_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) tick_take_i |-> tick_valid_o);

  staging_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep_block && return_stream |-> staging_chunks_q == '0);

  control_advance_a :
  assert property (@(posedge clk) disable iff (!rst_n) control_advance_i |-> control_ready_o);

  cp_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_count_q == (PTR_WIDTH + 1)'(FIFO_DEPTH));

  // every key and stream register is zero after a clear
  cleared_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      clear
  ) |-> key_q == '0 && key_o == '0 && counter_q[0] == '0 && counter_q[1] == '0 && fifo_zero &&
      fifo_count_q == '0 && tick_bits_q == '0 && !tick_valid_q && staging_q == '0 && next_q == '0 &&
      next_chunks_q == '0 && current_q == '0 && !control_ready_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
