module bfs_otp_formal
  import bfs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [4:0]      request_i,
    input logic [4:0]      write_i,
    input logic [4:0][2:0] region_i,
    input logic            puf_enable_i,
    input logic            otp_ready_i,
    input logic            otp_respond_i,
    input logic            otp_error_i
);

  localparam int unsigned CLIENTS = 5;
  localparam logic [2:0] REPAIR = 3'd3;
  localparam logic [2:0] PUF = 3'd4;
  localparam int unsigned SEQUENCE_WIDTH = 2;
  localparam int unsigned DEPTH = OTP_MAX_OUTSTANDING;
  localparam int unsigned COUNT_WIDTH = 3;

  typedef logic [SEQUENCE_WIDTH-1:0] sequence_t;

  typedef struct packed {
    logic puf;
    logic high;
    logic window;
  } region_t;

  // The address names the client and its place in that client's stream. The region bits
  // are free, so a request can fall in the repair area (0x40 to 0x7F), the PUF area (0x100
  // to 0x1FF), or an alias of either in eight bits (0x140, 0x0C0).
  typedef struct packed {
    region_t    region;
    logic       pad;
    logic [2:0] client;
    sequence_t  index;
  } address_t;

  typedef struct packed {
    logic write;
    address_t addr;
    logic wdata;
  } request_t;

  typedef struct packed {
    logic [SEQUENCE_WIDTH+2:0] rdata;
    logic error;
  } response_t;

  function automatic logic repair_area(logic [2:0] bits);
    region_t region;
    region = region_t'(bits);
    return !region.puf && !region.high && region.window;
  endfunction

  function automatic logic puf_area(logic [2:0] bits);
    region_t region;
    region = region_t'(bits);
    return region.puf;
  endfunction

  logic      [       CLIENTS-1:0] ready;
  request_t  [       CLIENTS-1:0] request;
  logic      [       CLIENTS-1:0] response_valid;
  response_t [       CLIENTS-1:0] response;

  logic                           otp_valid;
  logic                           otp_write;
  logic      [OTP_ADDR_WIDTH-1:0] otp_addr;
  logic      [OTP_DATA_WIDTH-1:0] otp_wdata;
  logic                           otp_respond;
  logic      [OTP_DATA_WIDTH-1:0] otp_rdata;
  logic                           otp_error;
  logic                           program_valid;
  logic                           program_error;
  logic      [OTP_ADDR_WIDTH-1:0] program_addr;
  logic      [OTP_DATA_WIDTH-1:0] program_wdata;

  bfs_otp_ctrl #(
      .req_t(request_t),
      .rsp_t(response_t)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .client0_req_valid_i (request_i[0]),
      .client0_req_ready_o (ready[0]),
      .client0_req_i       (request[0]),
      .client0_rsp_valid_o (response_valid[0]),
      .client0_rsp_o       (response[0]),
      .client1_req_valid_i (request_i[1]),
      .client1_req_ready_o (ready[1]),
      .client1_req_i       (request[1]),
      .client1_rsp_valid_o (response_valid[1]),
      .client1_rsp_o       (response[1]),
      .client2_req_valid_i (request_i[2]),
      .client2_req_ready_o (ready[2]),
      .client2_req_i       (request[2]),
      .client2_rsp_valid_o (response_valid[2]),
      .client2_rsp_o       (response[2]),
      .client3_req_valid_i (request_i[3]),
      .client3_req_ready_o (ready[3]),
      .client3_req_i       (request[3]),
      .client3_rsp_valid_o (response_valid[3]),
      .client3_rsp_o       (response[3]),
      .client4_req_valid_i (request_i[4]),
      .client4_req_ready_o (ready[4]),
      .client4_req_i       (request[4]),
      .client4_rsp_valid_o (response_valid[4]),
      .client4_rsp_o       (response[4]),
      .puf_program_enable_i(puf_enable_i),
      .otp_req_valid_o     (otp_valid),
      .otp_req_ready_i     (otp_ready_i),
      .otp_req_write_o     (otp_write),
      .otp_req_addr_o      (otp_addr),
      .otp_req_wdata_o     (otp_wdata),
      .otp_rsp_valid_i     (otp_respond),
      .otp_rsp_rdata_i     (otp_rdata),
      .otp_rsp_error_i     (otp_error),
      .otp_error_o         (),
      .program_valid_o     (program_valid),
      .program_error_o     (program_error),
      .program_addr_o      (program_addr),
      .program_wdata_o     (program_wdata)
  );

  // reset at the start
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  address_t               otp_address;
  logic                   accept;
  logic     [CLIENTS-1:0] refused;
  logic     [CLIENTS-1:0] refused_q;
  logic                   puf_enabled_q;

  // a repair request outside the repair area, and a PUF request outside the PUF area or a
  // PUF program without the enable, taken without reaching the pins
  always_comb begin
    refused = '0;
    refused[REPAIR] = request_i[REPAIR] && ready[REPAIR] && !repair_area(region_i[REPAIR]);
    refused[PUF] = request_i[PUF] && ready[PUF] &&
        (!puf_area(region_i[PUF]) || (write_i[PUF] && !puf_enable_i));
  end

  // the enable as it was when the PUF controller's last request was taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      puf_enabled_q <= 1'b0;
    end else if (request_i[PUF] && ready[PUF]) begin
      puf_enabled_q <= puf_enable_i;
    end
  end

  // clients: a request is held until it is taken
  sequence_t [CLIENTS-1:0]      sent_q;
  sequence_t [CLIENTS-1:0]      pinned_q;
  logic      [CLIENTS-1:0]      waiting_q;
  logic      [CLIENTS-1:0]      waiting_write_q;
  logic      [CLIENTS-1:0][2:0] waiting_region_q;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign request[c].write = write_i[c];
    assign request[c].addr.region = region_t'(region_i[c]);
    assign request[c].addr.pad = 1'b0;
    assign request[c].addr.client = 3'(c);
    assign request[c].addr.index = sent_q[c];
    assign request[c].wdata = write_i[c];

    always_comb begin
      if (waiting_q[c]) begin
        assume (request_i[c] && write_i[c] == waiting_write_q[c] && region_i[c] == waiting_region_q[c]);
      end
      // only the repair controller programs the repair area, only the PUF controller the PUF area
      if (c != REPAIR && request_i[c] && write_i[c]) assume (!repair_area(region_i[c]));
      if (c != PUF && request_i[c] && write_i[c]) assume (!puf_area(region_i[c]));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q[c] <= '0;
        pinned_q[c] <= '0;
        waiting_q[c] <= 1'b0;
        waiting_write_q[c] <= 1'b0;
        waiting_region_q[c] <= '0;
      end else begin
        if (request_i[c] && ready[c]) sent_q[c] <= sent_q[c] + 1'b1;
        // a refused request leaves in order as if it had been taken at the pins
        if ((accept && otp_address.client == 3'(c)) || refused[c]) begin
          pinned_q[c] <= pinned_q[c] + 1'b1;
        end
        waiting_q[c] <= request_i[c] && !ready[c];
        waiting_write_q[c] <= write_i[c];
        waiting_region_q[c] <= region_i[c];
      end
    end
  end

  // otp macro: answers in order after a free latency, and echoes the address
  // also for a program, so that every answer names its client
  typedef struct packed {
    logic write;
    address_t addr;
  } entry_t;

  entry_t queue_q[DEPTH];
  logic [COUNT_WIDTH-1:0] queue_count_q;

  assign otp_address = address_t'(otp_addr);
  assign accept = otp_valid && otp_ready_i;
  assign otp_respond = otp_respond_i && queue_count_q != '0;
  assign otp_rdata = OTP_DATA_WIDTH'(queue_q[0].addr);
  assign otp_error = otp_error_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < DEPTH; i++) queue_q[i] <= '0;
      queue_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (accept && COUNT_WIDTH'(i) == queue_count_q - COUNT_WIDTH'(otp_respond)) begin
          queue_q[i] <= '{write: otp_write, addr: otp_address};
        end else if (otp_respond && i + 1 < DEPTH) begin
          queue_q[i] <= queue_q[i+1];
        end
      end
      queue_count_q <= queue_count_q + COUNT_WIDTH'(accept) - COUNT_WIDTH'(otp_respond);
    end
  end

  // the answer of the last cycle, as the clients must see it now
  logic   answered_q;
  entry_t answered_q_entry;
  logic   answered_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= 1'b0;
      answered_q_entry <= '0;
      answered_error_q <= 1'b0;
      refused_q <= '0;
    end else begin
      refused_q <= refused;
      answered_q <= otp_respond;
      answered_q_entry <= queue_q[0];
      answered_error_q <= otp_error;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // every request reaches the pins once, in its client's order
      if (otp_valid) begin
        for (int unsigned c = 0; c < CLIENTS; c++) begin
          if (otp_address.client == 3'(c)) begin
            assert (otp_address.index == pinned_q[c]);
            assert (pinned_q[c] != sent_q[c]);
          end
        end
      end

      // the repair window: a repair request reaches the pins only inside the repair area,
      // and a program inside it only from the repair controller
      if (otp_valid && otp_address.client == REPAIR) assert (repair_area(otp_address.region));
      if (otp_valid && otp_write && repair_area(otp_address.region))
        assert (otp_address.client == REPAIR);

      // the PUF window: a PUF request reaches the pins only inside the PUF area, a program
      // inside it only from the PUF controller, and a PUF program only if the enable was
      // high when the controller took it
      if (otp_valid && otp_address.client == PUF) assert (puf_area(otp_address.region));
      if (otp_valid && otp_write && puf_area(otp_address.region))
        assert (otp_address.client == PUF);
      if (otp_valid && otp_write && otp_address.client == PUF) assert (puf_enabled_q);

      // every answer goes to the client that asked, once, the cycle after it, and a refused
      // request is answered with an error
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        assert (response_valid[c] == ((answered_q && answered_q_entry.addr.client == 3'(c)) || refused_q[c]));
        if (response_valid[c] && !refused_q[c]) begin
          assert (response[c].rdata == (SEQUENCE_WIDTH + 3)'(answered_q_entry.addr));
          assert (response[c].error == answered_error_q);
        end
        if (refused_q[c]) assert (!answered_q && response[c].error);
      end

      // a program is reported with its own address once it returns, as valid or as failed
      assert (program_valid == (answered_q && answered_q_entry.write && !answered_error_q));
      assert (program_error == (answered_q && answered_q_entry.write && answered_error_q));
      if (program_valid || program_error) begin
        assert (program_addr == OTP_ADDR_WIDTH'(answered_q_entry.addr));
      end

      // at most four requests between the controller and the macro
      assert (queue_count_q <= COUNT_WIDTH'(DEPTH));
      assert (4'(queue_count_q) + 4'(otp_valid) <= 4'(DEPTH));

      // helper invariants for the induction
      assert (u_dut.outstanding_q == queue_count_q + COUNT_WIDTH'(otp_valid));
      assert (u_dut.write_pointer_q == 2'(u_dut.read_pointer_q + 2'(u_dut.outstanding_q)));
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (COUNT_WIDTH'(i) < queue_count_q) begin
          assert (u_dut.tag_q[2'(u_dut.read_pointer_q+2'(i))] == answer_client(queue_q[i]));
          assert (u_dut.pending_q[2'(u_dut.read_pointer_q+2'(i))].write == queue_q[i].write);
          assert (u_dut.pending_q[2'(u_dut.read_pointer_q+2'(i))].addr == queue_q[i].addr);
        end
      end
      if (otp_valid) begin
        assert (u_dut.tag_q[2'(u_dut.read_pointer_q+2'(queue_count_q))] == answer_client(
            '{write: otp_write, addr: otp_address}
        ));
        assert (u_dut.pending_q[2'(u_dut.read_pointer_q+2'(queue_count_q))] == u_dut.out_req_q);
      end
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        assert (sent_q[c] - pinned_q[c] == SEQUENCE_WIDTH'(otp_valid && otp_address.client == 3'(c)));
      end
    end
  end

`ifdef REACH
  // the checks above are not vacuous
  logic [CLIENTS-1:0] response_valid_last_q;

  always_ff @(posedge clk) begin
    response_valid_last_q <= response_valid;
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      cover (queue_count_q == COUNT_WIDTH'(DEPTH));
      cover (u_dut.outstanding_q == COUNT_WIDTH'(DEPTH - 1) && response_valid[2]);
      cover (response_valid[0] && response_valid_last_q[1]);
      cover (program_valid);
      cover (program_error);
      cover (refused_q[REPAIR] && response_valid_last_q[REPAIR]);
      cover (otp_valid && otp_write && otp_address.client == REPAIR);
      cover (refused_q[PUF] && response_valid_last_q[PUF]);
      cover (refused_q[PUF] && response_valid_last_q[REPAIR]);
      cover (otp_valid && otp_write && otp_address.client == PUF);
      cover (otp_valid && !otp_write && otp_address.client == PUF && otp_address.region.window);
    end
  end
`endif

  function automatic logic [2:0] answer_client(entry_t entry);
    return entry.addr.client;
  endfunction

endmodule
