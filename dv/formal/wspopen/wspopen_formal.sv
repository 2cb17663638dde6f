// The read-back is judged at the pins by a model of sound WIRs, not by the port controller's
// own compare, and wsp_so is free, so any read-back can pass or fail.
module bfs_wspopen_formal
  import bfs_pkg::*;
#(
    localparam cfg_t CFG = '{
        NUM_CHAINS: 8,
        NUM_CHANNELS: 2,
        MAX_CHAIN_LEN: 2,
        RS_T: CFG_DEFAULT.RS_T,
        CAPTURE_GROUPS: 2,
        LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
        FLUSH_VERIFY: 1,
        GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
        SHIFT_DIV: 2,
        ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
        LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
        POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
        NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
        SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
        MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
        PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
        NUM_CORES: 2,
        MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS
    },
    localparam int unsigned CONTROL_BITS = butterfly_bits(CFG)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    trans_req_valid_i,
    input trans_req_t                              trans_req_i,
    input logic                                    quiesce_ack_i,
    input scan_cfg_t                               active_i,
    input logic           [                   1:0] bank_flush_slow_i,
    input quiesce_limit_t [                   1:0] bank_quiesce_limit_i,
    input logic                                    lbist_table_ok_i,
    input logic                                    lbist_done_i,
    input lbist_ctrl_t                             lbist_ctrl_i,
    input logic           [    CFG.NUM_CHAINS-1:0] lbist_chains_i,
    input logic                                    tick_allow_i,
    input logic                                    key_tick_valid_i,
    input logic           [2*CFG.NUM_CHANNELS-1:0] key_tick_bits_i,
    input logic           [      CONTROL_BITS-1:0] control_i,
    input logic                                    control_ready_i,
    input logic           [  CFG.NUM_CHANNELS-1:0] scan_in_i,
    input logic           [    CFG.NUM_CHAINS-1:0] chain_out_i,
    input mode_e          [                   1:0] bank_mode_i,
    input wir_codes_t     [                   1:0] bank_wir_codes_i,
    input logic                                    wsp_so_i
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned CHAIN = wir_chain_length(CFG);
  localparam int unsigned READ_WIDTH = $clog2(CHAIN + 1);
  localparam logic [READ_WIDTH-1:0] READ_ALL = READ_WIDTH'(CHAIN);

  // sequencer and wrapper port controller
  logic quiesce_req;
  logic [1:0] bank_lock;
  logic bank_unlock;
  logic commit;
  logic commit_bank;
  scan_ctrl_t scan_ctrl;
  scan_stat_t scan_stat;
  logic [CFG.NUM_CHAINS-1:0] check_vector;
  logic wsp_wrstn;
  logic wsp_select_wir;
  logic wsp_shift;
  logic wsp_capture;
  logic wsp_update;
  logic wsp_si;
  logic core_wrap_flush;

  bfs_transition_harness #(
      .CFG(CFG)
  ) u_transition (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trans_req_valid_i   (trans_req_valid_i),
      .trans_req_ready_o   (),
      .trans_req_i         (trans_req_i),
      .trans_rsp_valid_o   (),
      .trans_rsp_o         (),
      .busy_o              (),
      .boot_done_o         (),
      .core_held_o         (),
      .check_failed_o      (),
      .quiesce_req_o       (quiesce_req),
      .quiesce_ack_i       (quiesce_ack_i),
      .bank_lock_o         (bank_lock),
      .bank_unlock_o       (bank_unlock),
      .commit_o            (commit),
      .commit_bank_o       (commit_bank),
      .active_i            (active_i),
      .bank_flush_slow_i   (bank_flush_slow_i),
      .bank_quiesce_limit_i(bank_quiesce_limit_i),
      .bank_mode_i         (bank_mode_i),
      .bank_wir_codes_i    (bank_wir_codes_i),
      .scan_ctrl_o         (scan_ctrl),
      .scan_stat_i         (scan_stat),
      .check_vector_i      (check_vector),
      .lbist_table_ok_i    (lbist_table_ok_i),
      .lbist_done_i        (lbist_done_i),
      // memory BIST is never committed here, and the repair chain is loaded at once
      .mbist_table_ok_i    (1'b0),
      .mbist_done_i        (1'b0),
      .mbist_boundary_i    (1'b0),
      .repair_loaded_i     (1'b1),
      .enroll_done_i       (1'b0),
      .puf_boot_done_i     (1'b1),
      .key_stage_o         (),
      .key_commit_o        (),
      .key_drop_o          (),
      .wsp_req_valid_o     (),
      .wsp_req_ready_o     (),
      .wsp_req_o           (),
      .wsp_abort_o         (),
      .wsp_rsp_valid_o     (),
      .wsp_rsp_o           (),
      .wsp_wrstn_o         (wsp_wrstn),
      .wsp_select_wir_o    (wsp_select_wir),
      .wsp_shift_o         (wsp_shift),
      .wsp_capture_o       (wsp_capture),
      .wsp_update_o        (wsp_update),
      .wsp_si_o            (wsp_si),
      .wsp_so_i            (wsp_so_i),
      .core_wrap_flush_o   (core_wrap_flush),
      .wrapper_status_o    (),
      .wir_codes_o         ()
  );

  // scan port
  lbist_tick_t lbist_tick;
  logic [CFG.NUM_CHAINS-1:0] fold_chains;
  logic key_tick_take;
  logic control_advance;
  logic [CFG.NUM_CHANNELS-1:0] scan_out;
  logic scan_strobe;
  logic [CFG.NUM_CHAINS-1:0] chain_in;
  logic core_scan_enable;
  logic [CFG.CAPTURE_GROUPS*CFG.NUM_CORES-1:0] core_clock_enable;

  bfs_scan_port #(
      .CFG(CFG)
  ) u_scan_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .scan_ctrl_i        (scan_ctrl),
      .active_i           (active_i),
      .scan_stat_o        (scan_stat),
      .check_vector_o     (check_vector),
      .tick_allow_i       (tick_allow_i),
      .lbist_ctrl_i       (lbist_ctrl_i),
      .lbist_tick_o       (lbist_tick),
      .lbist_chains_i     (lbist_chains_i),
      .fold_chains_o      (fold_chains),
      .key_tick_valid_i   (key_tick_valid_i),
      .key_tick_bits_i    (key_tick_bits_i),
      .key_tick_take_o    (key_tick_take),
      .control_i          (control_i),
      .control_ready_i    (control_ready_i),
      .control_advance_o  (control_advance),
      .scan_in_i          (scan_in_i),
      .scan_out_o         (scan_out),
      .scan_strobe_o      (scan_strobe),
      .chain_in_o         (chain_in),
      .chain_out_i        (chain_out_i),
      .core_scan_enable_o (core_scan_enable),
      .core_clock_enable_o(core_clock_enable)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // The banks hold no code bits beyond the configured cores, and their mode and codes change
  // only by a write, which a locked bank refuses. The active mode and codes are those of the
  // bank committed last, and the other active settings change only in the cycle after a commit.
  localparam wir_codes_t CODE_MASK = wir_codes_t'({WIR_WIDTH * CORES{1'b1}});

  logic commit_q;
  scan_cfg_t active_q;
  logic [1:0] bank_locked_q;
  logic [1:0] bank_closed_q;
  mode_e [1:0] bank_mode_q;
  wir_codes_t [1:0] bank_wir_codes_q;
  mode_e committed_mode_q;
  wir_codes_t committed_codes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b1;
      bank_locked_q <= '0;
      bank_closed_q <= '0;
      committed_mode_q <= MODE_MISSION;
      committed_codes_q <= wir_codes_reset(CFG);
    end else begin
      commit_q <= commit;
      bank_locked_q <= (bank_unlock ? '0 : bank_locked_q) | bank_lock;
      bank_closed_q <= bank_locked_q | bank_lock;
      if (commit) begin
        committed_mode_q  <= bank_mode_i[commit_bank];
        committed_codes_q <= bank_wir_codes_i[commit_bank];
      end
    end
    active_q <= active_i;
    bank_mode_q <= bank_mode_i;
    bank_wir_codes_q <= bank_wir_codes_i;
  end

  // L within the specification's limit, and the short settings of the scan port's flush proof
  always_comb begin
    for (int b = 0; b < 2; b++) assume ((bank_wir_codes_i[b] & ~CODE_MASK) == '0);
    if (initialized && rst_n) begin
      assume (active_i.mode == committed_mode_q);
      assume (active_i.wir_codes == committed_codes_q);
      if (!commit_q) assume (active_i == active_q);
      assume (active_i.chain_length <= $bits(active_i.chain_length)'(CFG.MAX_CHAIN_LEN));
      assume (active_i.fill < 8'd2);
      assume (active_i.dead_cycles < 4'd4);
      assume (active_i.group_gap < 4'd4);
      for (int b = 0; b < 2; b++) begin
        assume (bank_quiesce_limit_i[b] < 8'd4);
        if (bank_closed_q[b]) begin
          assume (bank_mode_i[b] == bank_mode_q[b]);
          assume (bank_wir_codes_i[b] == bank_wir_codes_q[b]);
        end
      end
    end
  end

  // WIRs as the pins load them, wrapper 0 in the upper bits, and the read-back of the last
  // capture: each bit on wsp_so in the shift cycles after it must equal the captured bit
  function automatic logic [CHAIN-1:0] update_image(wir_codes_t codes);
    logic [CHAIN-1:0] image;
    for (int unsigned k = 0; k < CORES; k++) image[(CORES-1-k)*WIR_WIDTH+:WIR_WIDTH] = codes[k];
    return image;
  endfunction

  logic [CHAIN-1:0] shifted_q;
  logic [CHAIN-1:0] updated_q;
  logic [CHAIN-1:0] captured_q;
  logic [READ_WIDTH-1:0] read_count_q;
  logic read_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !wsp_wrstn) begin
      shifted_q <= '0;
      updated_q <= '0;
      captured_q <= '0;
      read_count_q <= '0;
      read_ok_q <= 1'b0;
    end else if (wsp_select_wir) begin
      if (wsp_shift) shifted_q <= {wsp_si, shifted_q[CHAIN-1:1]};
      else if (wsp_capture) shifted_q <= updated_q;
      if (wsp_update) updated_q <= shifted_q;
      if (wsp_capture) begin
        captured_q <= updated_q;
        read_count_q <= '0;
        read_ok_q <= 1'b1;
      end else if (wsp_shift && read_count_q != READ_ALL) begin
        read_count_q <= read_count_q + 1'b1;
        if (wsp_so_i != captured_q[read_count_q]) read_ok_q <= 1'b0;
      end
    end
  end

  logic read_passed;

  assign read_passed = read_count_q == READ_ALL && read_ok_q && captured_q == updated_q;

  // the fall of the override, and whether it fell since the flush began after a passed
  // read-back of the committed bank's codes
  logic [CHAIN-1:0] committed_image;
  logic past_valid_q = 1'b0;
  logic flush_q;
  logic fell;
  logic released;
  logic released_q;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    flush_q <= core_wrap_flush;
  end

  assign committed_image = update_image(committed_codes_q);
  assign fell = past_valid_q && flush_q && !core_wrap_flush;
  assign released = released_q || (fell && read_passed && updated_q == committed_image);

  always_ff @(posedge clk) begin
    if (!rst_n || scan_ctrl.flush_clear) released_q <= 1'b0;
    else released_q <= released;
  end

  // Pattern activity: a strobe or scan-out bit, the scan port open or running toward a pattern
  // session (from the cycle after the sequencer's control, as the port registers every pin),
  // or a core clock enable of a pattern.
  logic pattern_mode;
  logic session_q;
  logic pattern_clock_q;
  logic activity;

  assign pattern_mode = scan_ctrl.mode inside {MODE_LBIST, MODE_COMPRESSED, MODE_FULL};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_q <= 1'b0;
      pattern_clock_q <= 1'b0;
    end else begin
      session_q <= (scan_ctrl.open || scan_ctrl.run) && pattern_mode;
      // the cores of a staggered flush shift up to SHIFT_DIV - 1 cycles after its pulse
      pattern_clock_q <= pattern_mode && !scan_ctrl.flush_shift && !scan_ctrl.stagger;
    end
  end

  assign activity = scan_strobe || scan_out != '0 || session_q ||
      (pattern_clock_q && core_clock_enable != '0);

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      open_after_release_a : assert (!activity || (!core_wrap_flush && released));
      override_read_back_a : assert (!fell || read_passed);
      override_codes_a : assert (!fell || updated_q == (pattern_mode ? committed_image : '0));
    end
  end

`ifdef REACH
  // an entry into LBIST or compressed scan with sound WIRs and no abort or stall, so the
  // covers need few free inputs
  always_comb begin
    if (initialized) begin
      assume (quiesce_ack_i == quiesce_req);
      assume (trans_req_i.kind == TRANS_ENTER && trans_req_i.owner == OWNER_TAP);
      assume (trans_req_i.level == LEVEL_FULL);
      assume (tick_allow_i && key_tick_valid_i && control_ready_i);
      assume (chain_out_i == '0);
      assume (!lbist_done_i);
      assume (bank_flush_slow_i == '0);
      assume (active_i.chain_length == 13'd1 && active_i.fill == '0);
      assume (active_i.dead_cycles == '0 && active_i.group_gap == '0);
      assume (bank_quiesce_limit_i == '0 && active_i.lbist_seeds == '0);
      assume (active_i.flush_slow == 1'b0);
      assume (lbist_ctrl_i.go && !lbist_ctrl_i.unload);
      assume (lbist_chains_i == '0 && key_tick_bits_i == '0 && control_i == '0 && scan_in_i == '0);
      assume (wsp_so_i == shifted_q[0]);
      for (int b = 0; b < 2; b++) begin
        assume (bank_mode_i[b] inside {MODE_LBIST, MODE_COMPRESSED});
        assume (bank_wir_codes_i[b] == wir_codes_reset(CFG));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      cover (session_q && scan_ctrl.mode == MODE_COMPRESSED && released);
      cover (session_q && scan_ctrl.mode == MODE_LBIST && released);
      cover (scan_strobe && released);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{quiesce_req, lbist_tick, fold_chains, key_tick_take, control_advance,
                            chain_in, core_scan_enable};

endmodule
