module bfs_wsp_ctrl_tb
  import bfs_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // requests and responses
    input  logic                                req_valid,
    output logic                                req_ready,
    input  logic                                req_load,
    input  logic [MAX_CORES-1:0][WIR_WIDTH-1:0] req_codes,
    input  logic                                abort_op,
    output logic                                rsp_valid,
    output logic                                rsp_pass,
    output logic [MAX_CORES-1:0]                rsp_cores,
    input  logic                                isolate,
    input  logic                                release_override,
    input  logic                                scan_busy,
    // wrapper serial port
    output logic                                wsp_wrstn,
    output logic                                wsp_select_wir,
    output logic                                wsp_shift,
    output logic                                wsp_capture,
    output logic                                wsp_update,
    output logic                                wsp_si,
    input  logic                                wsp_so,
    // the controller reads the real wrappers' chain instead of the bench's model
    input  logic                                real_chain,
    output logic                                real_so,
    output logic                                core_wrap_flush,
    // WRAPPER_STATUS
    output logic [         31:0]                status
);

  localparam cfg_t CFG = '{
      NUM_CHAINS: CFG_DEFAULT.NUM_CHAINS,
      NUM_CHANNELS: CFG_DEFAULT.NUM_CHANNELS,
      MAX_CHAIN_LEN: CFG_DEFAULT.MAX_CHAIN_LEN,
      RS_T: CFG_DEFAULT.RS_T,
      CAPTURE_GROUPS: CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: CFG_DEFAULT.FLUSH_VERIFY,
      GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
      MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS,
      PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: NUM_CORES
  };

  wsp_req_t wsp_req;
  wsp_rsp_t wsp_rsp;
  wrapper_status_t wrapper_status;

  assign wsp_req = '{op: req_load ? WSP_OP_LOAD : WSP_OP_CHECK, codes: req_codes};

  bfs_wsp_ctrl #(
      .CFG(CFG)
  ) u_wsp_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_i            (wsp_req),
      .abort_i          (abort_op),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (wsp_rsp),
      .isolate_i        (isolate),
      .release_i        (release_override),
      .scan_busy_i      (scan_busy),
      .wsp_wrstn_o      (wsp_wrstn),
      .wsp_select_wir_o (wsp_select_wir),
      .wsp_shift_o      (wsp_shift),
      .wsp_capture_o    (wsp_capture),
      .wsp_update_o     (wsp_update),
      .wsp_si_o         (wsp_si),
      .wsp_so_i         (real_chain ? real_so : wsp_so),
      .core_wrap_flush_o(core_wrap_flush),
      .status_o         (wrapper_status)
  );

  // a daisy chain of small wrappers, whose WIRs the bench checks against its own chain
  logic [NUM_CORES:0] serial;
  assign serial[0] = wsp_si;
  assign real_so   = serial[NUM_CORES];

  for (genvar k = 0; k < NUM_CORES; k++) begin : g_wrapper
    bfs_wrapper #(
        .CFG        (CFG),
        .NUM_CHAINS (4),
        .NUM_INPUTS (1),
        .NUM_OUTPUTS(1),
        .SAFE_VALUE (1'b0),
        .SECRET_MASK(1'b0)
    ) u_wrapper (
        .clk                (clk),
        .wsp_wrstn          (wsp_wrstn),
        .wsp_select_wir     (wsp_select_wir),
        .wsp_shift          (wsp_shift),
        .wsp_capture        (wsp_capture),
        .wsp_update         (wsp_update),
        .wsp_si             (serial[k]),
        .wsp_so             (serial[k+1]),
        .core_wrap_flush    (core_wrap_flush),
        .scan_enable_i      (1'b0),
        .clock_enable_i     ('0),
        .wpi_i              ('0),
        .wpo_o              (),
        .core_scan_enable_o (),
        .core_clock_enable_o(),
        .core_chain_in_o    (),
        .core_chain_out_i   ('0),
        .terminal_i         (1'b0),
        .core_in_o          (),
        .core_out_i         (1'b0),
        .terminal_o         ()
    );
  end

  assign rsp_pass = wsp_rsp.pass;
  assign rsp_cores = wsp_rsp.cores;
  assign status = wrapper_status;

endmodule
