module tb_gate_reset;

  timeunit 1ps; timeprecision 1ps;

  import bfs_pkg::*;

  // the netlist is synthesized at the default point
  localparam int unsigned NUM_CHAINS = CFG_DEFAULT.NUM_CHAINS;
  localparam int unsigned NUM_CHANNELS = CFG_DEFAULT.NUM_CHANNELS;
  localparam int unsigned CLOCK_ENABLES = CFG_DEFAULT.CAPTURE_GROUPS * CFG_DEFAULT.NUM_CORES;

  localparam int unsigned CLK_HALF_PERIOD = 1111;
  localparam int unsigned TCK_HALF_PERIOD = 10000;
  localparam int unsigned RESET_FALL_TIME = 300;
  localparam int unsigned RESET_CHECK_TIME = 900;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned WINDOW_CYCLES = 5000;
  localparam int unsigned MISSION_RESET_CYCLE = 2000;
  localparam int unsigned MISSION_RESET_CYCLES = 8;
  localparam int unsigned OTP_LATENCY = 8;
  localparam int unsigned APB_WAITING_READ_CYCLE = 10;
  localparam int unsigned APB_IDLE_READ_CYCLE = 40;

  localparam logic [11:0] APB_ID_ADDRESS = 12'h000;
  localparam logic [11:0] APB_UNMAPPED_ADDRESS = 12'hffc;
  localparam logic [31:0] APB_ID_VALUE = 32'h4246_5314;
  localparam logic [7:0] IR_IDCODE = 8'h01;
  localparam logic [31:0] IDCODE_VALUE = 32'h1bf5_1001;
  localparam logic [31:0] ENTROPY_WORD = 32'h5a3c_96e1;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  tck;
  logic                                  tms;
  logic                                  tdi;
  logic                                  trst_n;
  logic                                  tdo;
  logic                                  tdo_oe;
  logic                                  alarm_o;
  logic                                  irq_o;
  logic       [        NUM_CHANNELS-1:0] scan_in;
  logic       [        NUM_CHANNELS-1:0] scan_out;
  logic                                  scan_strobe;
  logic       [          NUM_CHAINS-1:0] chain_in;
  logic       [          NUM_CHAINS-1:0] chain_out;
  logic                                  core_scan_enable;
  logic       [       CLOCK_ENABLES-1:0] core_clock_enable;
  logic                                  quiesce_req;
  logic                                  quiesce_ack;
  logic                                  wsp_wrstn;
  logic                                  wsp_select_wir;
  logic                                  wsp_shift;
  logic                                  wsp_capture;
  logic                                  wsp_update;
  logic                                  wsp_si;
  logic                                  wsp_so;
  logic                                  core_wrap_flush;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic       [                    11:0] paddr;
  logic       [                    31:0] pwdata;
  logic       [                     3:0] pstrb;
  logic       [                     2:0] pprot;
  logic                                  pready;
  logic       [                    31:0] prdata;
  logic                                  pslverr;
  logic                                  otp_req_valid;
  logic                                  otp_req_ready;
  logic                                  otp_req_write;
  logic       [      OTP_ADDR_WIDTH-1:0] otp_req_addr;
  logic       [                    31:0] otp_req_wdata;
  logic                                  otp_rsp_valid;
  logic       [                    31:0] otp_rsp_rdata;
  logic                                  otp_rsp_error;
  logic                                  entropy_valid;
  logic                                  entropy_ready;
  logic       [                    31:0] entropy_data;
  logic                                  puf_req_valid;
  logic                                  puf_req_ready;
  logic       [      PUF_ADDR_WIDTH-1:0] puf_req_addr;
  logic                                  puf_rsp_valid;
  logic       [      PUF_DATA_WIDTH-1:0] puf_rsp_data;
  logic       [           KEY_WIDTH-1:0] device_key_o;
  logic                                  device_key_valid_o;

  // no collar on the memory test bus
  mbist_cmd_t                            mbist_cmd;
  mbist_ret_t [CFG_DEFAULT.NUM_MEMS-1:0] mbist_ret;
  logic                                  mbist_chain_ret;

  assign mbist_ret = '0;
  assign mbist_chain_ret = 1'b0;

  bfs_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .alarm_o           (alarm_o),
      .irq_o             (irq_o),
      .tck               (tck),
      .tms               (tms),
      .tdi               (tdi),
      .trst_n            (trst_n),
      .tdo               (tdo),
      .tdo_oe            (tdo_oe),
      .scan_in           (scan_in),
      .scan_out          (scan_out),
      .scan_strobe       (scan_strobe),
      .chain_in          (chain_in),
      .chain_out         (chain_out),
      .core_scan_enable  (core_scan_enable),
      .core_clock_enable (core_clock_enable),
      .quiesce_req       (quiesce_req),
      .quiesce_ack       (quiesce_ack),
      .wsp_wrstn         (wsp_wrstn),
      .wsp_select_wir    (wsp_select_wir),
      .wsp_shift         (wsp_shift),
      .wsp_capture       (wsp_capture),
      .wsp_update        (wsp_update),
      .wsp_si            (wsp_si),
      .wsp_so            (wsp_so),
      .core_wrap_flush   (core_wrap_flush),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .otp_req_valid     (otp_req_valid),
      .otp_req_ready     (otp_req_ready),
      .otp_req_write     (otp_req_write),
      .otp_req_addr      (otp_req_addr),
      .otp_req_wdata     (otp_req_wdata),
      .otp_rsp_valid     (otp_rsp_valid),
      .otp_rsp_rdata     (otp_rsp_rdata),
      .otp_rsp_error     (otp_rsp_error),
      .entropy_valid     (entropy_valid),
      .entropy_ready     (entropy_ready),
      .entropy_data      (entropy_data),
      .puf_req_valid     (puf_req_valid),
      .puf_req_ready     (puf_req_ready),
      .puf_req_addr      (puf_req_addr),
      .puf_rsp_valid     (puf_rsp_valid),
      .puf_rsp_data      (puf_rsp_data),
      .device_key_o      (device_key_o),
      .device_key_valid_o(device_key_valid_o),
      .mbist_cmd         (mbist_cmd),
      .mbist_ret         (mbist_ret),
      .mbist_chain_ret   (mbist_chain_ret)
  );

  // clocks
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PERIOD) clk = !clk;
  end

  initial begin
    tck = 1'b0;
    forever #(TCK_HALF_PERIOD) tck = !tck;
  end

  // cycle count from the first rising edge of clk
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned reset_checks = 0;
  logic system_in_reset;
  logic known_window;
  assign system_in_reset = (cycle >= 1 && cycle <= RESET_CYCLES) ||
      (cycle > MISSION_RESET_CYCLE && cycle <= MISSION_RESET_CYCLE + MISSION_RESET_CYCLES);
  assign known_window = cycle > RESET_CYCLES && cycle <= RESET_CYCLES + WINDOW_CYCLES;

  // Both resets start unknown and fall before the first clock edge, so every register of the
  // netlist starts at X and the asynchronous reset alone must set the reset values.
  initial begin
    rst_n  = 1'bx;
    trst_n = 1'bx;
    #(RESET_FALL_TIME);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    wait (cycle == RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;

    // rst_n alone, from mission mode after the boot flush
    wait (cycle == MISSION_RESET_CYCLE);
    #(RESET_FALL_TIME);
    rst_n = 1'b0;
    #(RESET_CHECK_TIME - RESET_FALL_TIME);
    check_reset_values();
    reset_checks++;
    wait (cycle == MISSION_RESET_CYCLE + MISSION_RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;
  end

  // tap: release with TMS high, then IDCODE through an IR and a DR scan
  logic [31:0] idcode_read;

  task automatic tap_step(input logic tms_value, input logic tdi_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
  endtask

  initial begin
    tms = 1'b1;
    tdi = 1'b0;
    idcode_read = '0;
    wait (cycle == RESET_CYCLES);
    @(negedge tck);
    trst_n = 1'b1;
    repeat (4) tap_step(1'b1, 1'b0);
    tap_step(1'b0, 1'b0);

    // select IR, capture, shift
    tap_step(1'b1, 1'b0);
    tap_step(1'b1, 1'b0);
    tap_step(1'b0, 1'b0);
    tap_step(1'b0, 1'b0);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      tap_step(bit_index == 7, IR_IDCODE[bit_index]);
    end
    tap_step(1'b1, 1'b0);
    tap_step(1'b0, 1'b0);

    // select DR, capture, shift
    tap_step(1'b1, 1'b0);
    tap_step(1'b0, 1'b0);
    tap_step(1'b0, 1'b0);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      tap_step(bit_index == 31, 1'b0);
      @(posedge tck);
      idcode_read[bit_index] = tdo;
    end
    tap_step(1'b1, 1'b0);
    tap_step(1'b0, 1'b0);
  end

  // otp: every request taken at once and answered with an erased word after a fixed latency
  int unsigned otp_due[$];

  initial begin
    otp_req_ready = 1'b1;
    otp_rsp_valid = 1'b0;
    otp_rsp_rdata = '0;
    otp_rsp_error = 1'b0;
  end

  always @(negedge clk) begin
    if (rst_n !== 1'b1) otp_due.delete();
    otp_rsp_valid <= 1'b0;
    if (otp_due.size() != 0 && otp_due[0] == cycle) begin
      void'(otp_due.pop_front());
      otp_rsp_valid <= 1'b1;
    end
    if (otp_req_valid === 1'b1 && otp_req_ready) begin
      otp_due.push_back(cycle + OTP_LATENCY);
    end
  end

  // puf macro: erased slots start no reconstruction, but every request is still answered
  int unsigned puf_due[$];

  initial begin
    puf_req_ready = 1'b1;
    puf_rsp_valid = 1'b0;
    puf_rsp_data  = '0;
  end

  always @(negedge clk) begin
    if (rst_n !== 1'b1) puf_due.delete();
    puf_rsp_valid <= 1'b0;
    if (puf_due.size() != 0 && puf_due[0] == cycle) begin
      void'(puf_due.pop_front());
      puf_rsp_valid <= 1'b1;
    end
    if (puf_req_valid === 1'b1 && puf_req_ready) begin
      puf_due.push_back(cycle + OTP_LATENCY);
    end
  end

  // idle core and tester, and a wrapper chain that reads WS_BYPASS in every WIR check
  initial begin
    scan_in = '0;
    chain_out = '0;
    wsp_so = 1'b0;
    entropy_valid = 1'b1;
    entropy_data = ENTROPY_WORD;
  end

  always @(negedge clk) quiesce_ack <= quiesce_req === 1'b1;

  // apb: one read left waiting by the reset, then an idle read and an unmapped one
  logic        [31:0] apb_read_data      [3];
  logic               apb_read_error     [3];
  int unsigned        apb_reads_done = 0;

  task automatic apb_read(input logic [11:0] address);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (pready !== 1'b1 && cycle < RESET_CYCLES + WINDOW_CYCLES);
    apb_read_data[apb_reads_done]  = prdata;
    apb_read_error[apb_reads_done] = pslverr;
    apb_reads_done++;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    wait (cycle == APB_WAITING_READ_CYCLE);
    apb_read(APB_ID_ADDRESS);
    wait (cycle == APB_IDLE_READ_CYCLE);
    apb_read(APB_ID_ADDRESS);
    apb_read(APB_UNMAPPED_ADDRESS);
  end

  // boot flush end after each release, seen as the fall of quiesce_req
  int unsigned quiesce_release_cycle = 0;
  int unsigned mission_quiesce_release_cycle = 0;
  always @(posedge clk) begin
    if (known_window && quiesce_req === 1'b0) begin
      if (cycle <= MISSION_RESET_CYCLE && quiesce_release_cycle == 0) begin
        quiesce_release_cycle <= cycle - RESET_CYCLES;
      end
      if (cycle > MISSION_RESET_CYCLE + MISSION_RESET_CYCLES && mission_quiesce_release_cycle == 0) begin
        mission_quiesce_release_cycle <= cycle - MISSION_RESET_CYCLE - MISSION_RESET_CYCLES;
      end
    end
  end

  initial begin
    wait (cycle == RESET_CYCLES + WINDOW_CYCLES + 1);
    $display("gate reset: outputs checked for %0d cycles of reset and %0d after its release",
             RESET_CYCLES, WINDOW_CYCLES);
    $display("gate reset: quiesce_req released %0d cycles after the reset from X",
             quiesce_release_cycle);
    $display("gate reset: quiesce_req released %0d cycles after the reset in mission mode",
             mission_quiesce_release_cycle);
    $finish;
  end

  // reset values, once before the first clock edge and then at every falling edge in reset
  function automatic void check_reset_values();
    assert (alarm_o === 1'b0)
    else $error("alarm_o is %b in reset", alarm_o);
    assert (irq_o === 1'b0)
    else $error("irq_o is %b in reset", irq_o);
    assert (pready === 1'b0)
    else $error("pready is %b in reset", pready);
    assert (pslverr === 1'b0)
    else $error("pslverr is %b in reset", pslverr);
    assert (scan_strobe === 1'b0)
    else $error("scan_strobe is %b in reset", scan_strobe);
    assert (scan_out === '0)
    else $error("scan_out is %b in reset", scan_out);
    assert (chain_in === '0)
    else $error("chain_in is not zero in reset");
    assert (core_scan_enable === 1'b0)
    else $error("core_scan_enable is %b in reset", core_scan_enable);
    assert (core_clock_enable === '0)
    else $error("core_clock_enable is %b in reset", core_clock_enable);
    assert (quiesce_req === 1'b1)
    else $error("quiesce_req is %b in reset", quiesce_req);
    assert (core_wrap_flush === 1'b1)
    else $error("core_wrap_flush is %b in reset", core_wrap_flush);
    assert (wsp_wrstn === 1'b0)
    else $error("wsp_wrstn is %b in reset", wsp_wrstn);
    assert (wsp_select_wir === 1'b0)
    else $error("wsp_select_wir is %b in reset", wsp_select_wir);
    assert (wsp_shift === 1'b0)
    else $error("wsp_shift is %b in reset", wsp_shift);
    assert (wsp_capture === 1'b0)
    else $error("wsp_capture is %b in reset", wsp_capture);
    assert (wsp_update === 1'b0)
    else $error("wsp_update is %b in reset", wsp_update);
    assert (wsp_si === 1'b0)
    else $error("wsp_si is %b in reset", wsp_si);
    assert (otp_req_valid === 1'b0)
    else $error("otp_req_valid is %b in reset", otp_req_valid);
    assert (entropy_ready === 1'b0)
    else $error("entropy_ready is %b in reset", entropy_ready);
    assert (mbist_cmd === '0)
    else $error("mbist_cmd is not zero in reset");
    assert (puf_req_valid === 1'b0)
    else $error("puf_req_valid is %b in reset", puf_req_valid);
    assert (puf_req_addr === '0)
    else $error("puf_req_addr is %h in reset", puf_req_addr);
    assert (device_key_valid_o === 1'b0)
    else $error("device_key_valid_o is %b in reset", device_key_valid_o);
    assert (device_key_o === '0)
    else $error("device_key_o is not zero in reset");
    if (trst_n === 1'b0) begin
      assert (tdo_oe === 1'b0)
      else $error("tdo_oe is %b in reset", tdo_oe);
      assert (tdo === 1'b0)
      else $error("tdo is %b in reset", tdo);
    end
  endfunction

  initial begin
    #(RESET_CHECK_TIME);
    check_reset_values();
    reset_checks++;
  end

  always @(negedge clk) begin
    if (system_in_reset) begin
      check_reset_values();
      reset_checks++;
    end
  end

  // control outputs known after the release
  assert property (@(posedge clk) known_window |-> !$isunknown(alarm_o));
  assert property (@(posedge clk) known_window |-> !$isunknown(irq_o));
  assert property (@(posedge clk) known_window |-> !$isunknown(pready));
  assert property (@(posedge clk) known_window |-> !$isunknown(pslverr));
  assert property (@(posedge clk) known_window |-> !$isunknown(scan_strobe));
  assert property (@(posedge clk) known_window |-> !$isunknown(core_scan_enable));
  assert property (@(posedge clk) known_window |-> !$isunknown(core_clock_enable));
  assert property (@(posedge clk) known_window |-> !$isunknown(quiesce_req));
  assert property (@(posedge clk) known_window |-> !$isunknown(core_wrap_flush));
  assert property (@(posedge clk) known_window |-> !$isunknown(wsp_wrstn));
  assert property (@(posedge clk) known_window |-> !$isunknown(wsp_select_wir));
  assert property (@(posedge clk) known_window |-> !$isunknown(wsp_shift));
  assert property (@(posedge clk) known_window |-> !$isunknown(wsp_capture));
  assert property (@(posedge clk) known_window |-> !$isunknown(wsp_update));
  assert property (@(posedge clk) known_window |-> !$isunknown(wsp_si));
  assert property (@(posedge clk) known_window |-> !$isunknown(otp_req_valid));
  assert property (@(posedge clk) known_window |-> !$isunknown(entropy_ready));
  assert property (@(posedge clk) known_window |-> !$isunknown(mbist_cmd));
  assert property (@(posedge clk) known_window |-> !$isunknown(puf_req_valid));
  assert property (@(posedge clk) known_window |-> !$isunknown(device_key_valid_o));
  assert property (@(posedge clk) known_window |-> !$isunknown(device_key_o));
  assert property (@(posedge clk) known_window |-> !$isunknown(tdo_oe));
  assert property (@(posedge tck) known_window |-> !$isunknown(tdo_oe));

  // with no session the override falls and rises with quiesce_req
  assert property (@(posedge clk) known_window |-> core_wrap_flush === quiesce_req);

  // the accesses and the IDCODE scan completed with the specified values
  final begin
    assert (reset_checks == RESET_CYCLES + MISSION_RESET_CYCLES + 2)
    else $error("%0d reset checks ran", reset_checks);
    assert (apb_reads_done == 3)
    else $error("%0d of 3 reads completed", apb_reads_done);
    assert (apb_read_data[0] === APB_ID_VALUE && apb_read_error[0] === 1'b0)
    else $error("waiting read returned %h, error %b", apb_read_data[0], apb_read_error[0]);
    assert (apb_read_data[1] === APB_ID_VALUE && apb_read_error[1] === 1'b0)
    else $error("ID read returned %h, error %b", apb_read_data[1], apb_read_error[1]);
    assert (apb_read_data[2] === '0 && apb_read_error[2] === 1'b1)
    else $error("unmapped read returned %h, error %b", apb_read_data[2], apb_read_error[2]);
    assert (idcode_read === IDCODE_VALUE)
    else $error("IDCODE read %h", idcode_read);
  end

endmodule
