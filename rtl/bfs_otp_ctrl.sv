module bfs_otp_ctrl #(
    parameter type req_t = bfs_pkg::otp_req_t,
    parameter type rsp_t = bfs_pkg::otp_rsp_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // key store
    input  logic                               client0_req_valid_i,
    output logic                               client0_req_ready_o,
    input  req_t                               client0_req_i,
    output logic                               client0_rsp_valid_o,
    output rsp_t                               client0_rsp_o,
    // authenticator
    input  logic                               client1_req_valid_i,
    output logic                               client1_req_ready_o,
    input  req_t                               client1_req_i,
    output logic                               client1_rsp_valid_o,
    output rsp_t                               client1_rsp_o,
    // register block
    input  logic                               client2_req_valid_i,
    output logic                               client2_req_ready_o,
    input  req_t                               client2_req_i,
    output logic                               client2_rsp_valid_o,
    output rsp_t                               client2_rsp_o,
    // repair controller, words OTP_REPAIR_BASE to OTP_REPAIR_LAST only
    input  logic                               client3_req_valid_i,
    output logic                               client3_req_ready_o,
    input  req_t                               client3_req_i,
    output logic                               client3_rsp_valid_o,
    output rsp_t                               client3_rsp_o,
    // PUF controller, words OTP_PUF_BASE to OTP_PUF_LAST only, programs only while enabled
    input  logic                               client4_req_valid_i,
    output logic                               client4_req_ready_o,
    input  req_t                               client4_req_i,
    output logic                               client4_rsp_valid_o,
    output rsp_t                               client4_rsp_o,
    input  logic                               puf_program_enable_i,
    // otp pins
    output logic                               otp_req_valid_o,
    input  logic                               otp_req_ready_i,
    output logic                               otp_req_write_o,
    output logic [bfs_pkg::OTP_ADDR_WIDTH-1:0] otp_req_addr_o,
    output logic [bfs_pkg::OTP_DATA_WIDTH-1:0] otp_req_wdata_o,
    input  logic                               otp_rsp_valid_i,
    input  logic [bfs_pkg::OTP_DATA_WIDTH-1:0] otp_rsp_rdata_i,
    input  logic                               otp_rsp_error_i,
    output logic                               otp_error_o,
    // every program answered by the otp, for the key store's live copy
    output logic                               program_valid_o,
    output logic                               program_error_o,
    output logic [bfs_pkg::OTP_ADDR_WIDTH-1:0] program_addr_o,
    output logic [bfs_pkg::OTP_DATA_WIDTH-1:0] program_wdata_o
);

  localparam int unsigned MAX_OUTSTANDING = bfs_pkg::OTP_MAX_OUTSTANDING;
  localparam int unsigned POINTER_WIDTH = unsigned'($clog2(MAX_OUTSTANDING));
  localparam int unsigned COUNT_WIDTH = unsigned'($clog2(MAX_OUTSTANDING + 1));
  localparam int unsigned CLIENTS = 5;
  localparam logic [bfs_pkg::OTP_ADDR_WIDTH-1:0] PUF_AREA_MASK = bfs_pkg::OTP_PUF_LAST ^ bfs_pkg::OTP_PUF_BASE;

  typedef enum logic [2:0] {
    CLIENT_KEYSTORE = 3'd0,
    CLIENT_AUTH     = 3'd1,
    CLIENT_REGS     = 3'd2,
    CLIENT_REPAIR   = 3'd3,
    CLIENT_PUF      = 3'd4
  } client_e;

  function automatic logic in_repair_area(logic [bfs_pkg::OTP_ADDR_WIDTH-1:0] addr);
    return addr >= bfs_pkg::OTP_REPAIR_BASE && addr <= bfs_pkg::OTP_REPAIR_LAST;
  endfunction

  // the PUF area is aligned, so its top address is the all-ones word of the mask
  function automatic logic in_puf_area(logic [bfs_pkg::OTP_ADDR_WIDTH-1:0] addr);
    return (addr & ~PUF_AREA_MASK) == bfs_pkg::OTP_PUF_BASE;
  endfunction

  logic                                  out_valid_q;
  req_t                                  out_req_q;
  logic    [            COUNT_WIDTH-1:0] outstanding_q;
  client_e                               tag_q           [MAX_OUTSTANDING];
  req_t                                  pending_q       [MAX_OUTSTANDING];
  logic    [          POINTER_WIDTH-1:0] write_pointer_q;
  logic    [          POINTER_WIDTH-1:0] read_pointer_q;
  logic                                  can_issue;
  logic                                  issue;
  logic                                  drained;
  logic                                  refuse;
  logic                                  repair_outside;
  logic                                  puf_outside;
  client_e                               selected;
  req_t                                  selected_req;
  logic                                  otp_accept;
  client_e                               head;
  logic    [                CLIENTS-1:0] rsp_valid_q;
  rsp_t                                  rsp_q;
  logic                                  otp_error_q;
  logic                                  program_valid_q;
  logic                                  program_error_q;
  logic    [bfs_pkg::OTP_ADDR_WIDTH-1:0] program_addr_q;
  logic    [bfs_pkg::OTP_DATA_WIDTH-1:0] program_wdata_q;

  // fixed priority, key store first and PUF controller last
  always_comb begin
    selected     = CLIENT_PUF;
    selected_req = client4_req_i;
    if (client0_req_valid_i) begin
      selected     = CLIENT_KEYSTORE;
      selected_req = client0_req_i;
    end else if (client1_req_valid_i) begin
      selected     = CLIENT_AUTH;
      selected_req = client1_req_i;
    end else if (client2_req_valid_i) begin
      selected     = CLIENT_REGS;
      selected_req = client2_req_i;
    end else if (client3_req_valid_i) begin
      selected     = CLIENT_REPAIR;
      selected_req = client3_req_i;
    end
  end

  // A repair request outside the repair area, and a PUF request outside the PUF area or a PUF
  // program without the enable, never reaches the pins. It is taken once nothing is outstanding
  // and answered with an error, so the client still sees its answers in order.
  assign repair_outside = !in_repair_area(client3_req_i.addr);
  assign puf_outside = !in_puf_area(
      client4_req_i.addr
  ) || (client4_req_i.write && !puf_program_enable_i);
  assign refuse = (selected == CLIENT_REPAIR && client3_req_valid_i && repair_outside)
                || (selected == CLIENT_PUF && client4_req_valid_i && puf_outside);
  assign drained = outstanding_q == '0;
  assign can_issue = (!out_valid_q || otp_req_ready_i) && (outstanding_q < COUNT_WIDTH'(MAX_OUTSTANDING));
  assign issue = can_issue && !refuse
               && (client0_req_valid_i || client1_req_valid_i || client2_req_valid_i || client3_req_valid_i
                   || client4_req_valid_i);
  assign client0_req_ready_o = can_issue && (selected == CLIENT_KEYSTORE);
  assign client1_req_ready_o = can_issue && (selected == CLIENT_AUTH);
  assign client2_req_ready_o = can_issue && (selected == CLIENT_REGS);
  assign client3_req_ready_o = (selected == CLIENT_REPAIR) && (refuse ? drained : can_issue);
  assign client4_req_ready_o = (selected == CLIENT_PUF) && (refuse ? drained : can_issue);

  // pin request register
  assign otp_accept = out_valid_q && otp_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_req_q   <= '0;
    end else if (issue) begin
      out_valid_q <= 1'b1;
      out_req_q   <= selected_req;
    end else if (otp_accept) begin
      out_valid_q <= 1'b0;
    end
  end

  assign otp_req_valid_o = out_valid_q;
  assign otp_req_write_o = out_req_q.write;
  assign otp_req_addr_o  = out_req_q.addr;
  assign otp_req_wdata_o = out_req_q.wdata;

  // in-order tag fifo
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < MAX_OUTSTANDING; i++) begin
        tag_q[i] <= CLIENT_KEYSTORE;
        pending_q[i] <= '0;
      end
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      outstanding_q   <= '0;
    end else begin
      if (issue) begin
        tag_q[write_pointer_q]     <= selected;
        pending_q[write_pointer_q] <= selected_req;
        write_pointer_q            <= write_pointer_q + 1'b1;
      end
      if (otp_rsp_valid_i) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (issue && !otp_rsp_valid_i) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!issue && otp_rsp_valid_i) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  assign head = tag_q[read_pointer_q];

  // response routing, registered on entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (otp_rsp_valid_i) begin
        rsp_valid_q[head] <= 1'b1;
        rsp_q.rdata       <= otp_rsp_rdata_i;
        rsp_q.error       <= otp_rsp_error_i;
      end else if (refuse && drained) begin
        rsp_valid_q[selected] <= 1'b1;
        rsp_q.rdata           <= '0;
        rsp_q.error           <= 1'b1;
      end
    end
  end

  assign client0_rsp_valid_o = rsp_valid_q[CLIENT_KEYSTORE];
  assign client1_rsp_valid_o = rsp_valid_q[CLIENT_AUTH];
  assign client2_rsp_valid_o = rsp_valid_q[CLIENT_REGS];
  assign client3_rsp_valid_o = rsp_valid_q[CLIENT_REPAIR];
  assign client4_rsp_valid_o = rsp_valid_q[CLIENT_PUF];
  assign client0_rsp_o       = rsp_q;
  assign client1_rsp_o       = rsp_q;
  assign client2_rsp_o       = rsp_q;
  assign client3_rsp_o       = rsp_q;
  assign client4_rsp_o       = rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_error_q <= 1'b0;
    end else if (otp_rsp_valid_i && otp_rsp_error_i) begin
      otp_error_q <= 1'b1;
    end
  end

  assign otp_error_o = otp_error_q;

  // A program is reported as valid once its response returns without an error, so the key
  // store's copies hold what a boot would read. A program that returns an error is reported
  // apart, because the macro can have set some of its bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_valid_q <= 1'b0;
      program_error_q <= 1'b0;
      program_addr_q  <= '0;
      program_wdata_q <= '0;
    end else begin
      program_valid_q <= otp_rsp_valid_i && pending_q[read_pointer_q].write && !otp_rsp_error_i;
      program_error_q <= otp_rsp_valid_i && pending_q[read_pointer_q].write && otp_rsp_error_i;
      if (otp_rsp_valid_i && pending_q[read_pointer_q].write) begin
        program_addr_q  <= pending_q[read_pointer_q].addr;
        program_wdata_q <= pending_q[read_pointer_q].wdata;
      end
    end
  end

  assign program_valid_o = program_valid_q;
  assign program_error_o = program_error_q;
  assign program_addr_o  = program_addr_q;
  assign program_wdata_o = program_wdata_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert ((bfs_pkg::OTP_PUF_BASE & PUF_AREA_MASK) == '0 && ((PUF_AREA_MASK + 1'b1) & PUF_AREA_MASK) == '0)
    else $fatal(1, "the PUF area must be an aligned power of two words");
  end

  outstanding_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= COUNT_WIDTH'(MAX_OUTSTANDING))
  else $error("more than four otp requests outstanding");

  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) otp_rsp_valid_i |-> outstanding_q != '0)
  else $error("otp response without a request");

  response_after_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   otp_rsp_valid_i |-> outstanding_q > (out_valid_q ? 1 : 0))
  else $error("otp response before its request was accepted");

  request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_q && !otp_req_ready_i |=> out_valid_q && $stable(
      out_req_q
  ))
  else $error("otp request changed before it was accepted");

  client0_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   client0_req_valid_i && !client0_req_ready_o
                   |=> client0_req_valid_i && $stable(
      client0_req_i
  ));

  client1_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   client1_req_valid_i && !client1_req_ready_o
                   |=> client1_req_valid_i && $stable(
      client1_req_i
  ));

  client2_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   client2_req_valid_i && !client2_req_ready_o
                   |=> client2_req_valid_i && $stable(
      client2_req_i
  ));

  client3_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   client3_req_valid_i && !client3_req_ready_o
                   |=> client3_req_valid_i && $stable(
      client3_req_i
  ));

  client4_request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   client4_req_valid_i && !client4_req_ready_o
                   |=> client4_req_valid_i && $stable(
      client4_req_i
  ));

  single_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        client0_req_ready_o && client0_req_valid_i,
        client1_req_ready_o && client1_req_valid_i,
        client2_req_ready_o && client2_req_valid_i,
        client3_req_ready_o && client3_req_valid_i,
        client4_req_ready_o && client4_req_valid_i
      }
  ));

  inputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {otp_req_ready_i, otp_rsp_valid_i, puf_program_enable_i}
  ));

  // reference order of the requests taken, by client
  client_e issued_q[$];
  client_e answered_q;
  logic    answered_valid_q;
  logic    refused_q;
  client_e refused_client_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q.delete();
      answered_valid_q <= 1'b0;
      answered_q <= CLIENT_KEYSTORE;
      refused_q <= 1'b0;
      refused_client_q <= CLIENT_KEYSTORE;
    end else begin
      answered_valid_q <= otp_rsp_valid_i && issued_q.size() != 0;
      if (otp_rsp_valid_i && issued_q.size() != 0) answered_q <= issued_q.pop_front();
      if (issue) issued_q.push_back(selected);
      refused_q <= (client3_req_valid_i && client3_req_ready_o && refuse)
                || (client4_req_valid_i && client4_req_ready_o && refuse);
      refused_client_q <= selected;
    end
  end

  // each answer goes to the client that asked, once, the cycle after it
  answer_to_requester_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_q == (answered_valid_q ? CLIENTS'(1) << answered_q
                      : refused_q ? CLIENTS'(1) << refused_client_q : CLIENTS'(0)));
  refusal_answered_with_error_a :
  assert property (@(posedge clk) disable iff (!rst_n) refused_q |-> rsp_q.error && !answered_valid_q);

  // the pin request was taken last, so its client is the newest tag
  client_e pin_client;
  assign pin_client = tag_q[write_pointer_q-1'b1];

  client3_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && pin_client == CLIENT_REPAIR |-> in_repair_area(
      otp_req_addr_o
  ));
  repair_area_programs_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && otp_req_write_o && in_repair_area(
      otp_req_addr_o
  ) |-> pin_client == CLIENT_REPAIR);

  client4_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && pin_client == CLIENT_PUF |-> in_puf_area(
      otp_req_addr_o
  ));

  puf_area_programs_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otp_req_valid_o && otp_req_write_o && in_puf_area(
      otp_req_addr_o
  ) |-> pin_client == CLIENT_PUF);

  // judged when the controller takes the program from the client
  client4_program_enabled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && selected == CLIENT_PUF && selected_req.write |-> puf_program_enable_i);

  logic reads_only;

  always_comb begin
    reads_only = 1'b1;
    for (int unsigned i = 0; i < MAX_OUTSTANDING; i++) begin
      if (pending_q[i].write) reads_only = 1'b0;
    end
  end

  cp_four_reads_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n)
      outstanding_q == COUNT_WIDTH'(MAX_OUTSTANDING) && reads_only);
  cp_repair_request_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused_q && refused_client_q == CLIENT_REPAIR);
  cp_puf_request_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      client4_req_valid_i && client4_req_ready_o && refuse && !in_puf_area(
      client4_req_i.addr
  ));
  cp_puf_program_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      client4_req_valid_i && client4_req_ready_o && refuse && client4_req_i.write && in_puf_area(
      client4_req_i.addr
  ));
  cp_puf_program :
  cover property (@(posedge clk) disable iff (!rst_n) otp_req_valid_o && otp_req_write_o && pin_client == CLIENT_PUF);
`endif

endmodule
