// The flush rule is proved at the shortest flush, a shift divider of 2 and short dead, gap and
// quiesce settings, with the decompressor and compactor outputs cut free. At a flush of six the
// property-directed engine took minutes, and ten times that under load. The other properties
// are proved by k-induction at the default configuration, with quiet_a as their lemma, and again
// beside the flush rule at its size, where they let the property-directed engine converge.
`ifdef FLUSH_PROOF
`define SCANPORT_CHAINS 8
`define SCANPORT_CHANNELS 2
`define SCANPORT_GROUPS 2
`define SCANPORT_CHAIN_LEN 2
`define SCANPORT_VERIFY 1
`define SCANPORT_SHIFT_DIV 2
`else
`define SCANPORT_CHAINS CFG_DEFAULT.NUM_CHAINS
`define SCANPORT_CHANNELS CFG_DEFAULT.NUM_CHANNELS
`define SCANPORT_GROUPS CFG_DEFAULT.CAPTURE_GROUPS
`define SCANPORT_CHAIN_LEN CFG_DEFAULT.MAX_CHAIN_LEN
`define SCANPORT_VERIFY CFG_DEFAULT.FLUSH_VERIFY
`define SCANPORT_SHIFT_DIV CFG_DEFAULT.SHIFT_DIV
`endif

module bfs_scanport_formal
  import bfs_pkg::*;
#(
    localparam cfg_t CFG = '{
        NUM_CHAINS: `SCANPORT_CHAINS,
        NUM_CHANNELS: `SCANPORT_CHANNELS,
        MAX_CHAIN_LEN: `SCANPORT_CHAIN_LEN,
        RS_T: CFG_DEFAULT.RS_T,
        CAPTURE_GROUPS: `SCANPORT_GROUPS,
        LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
        FLUSH_VERIFY: `SCANPORT_VERIFY,
        GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
        SHIFT_DIV: `SCANPORT_SHIFT_DIV,
        ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
        LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
        POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
        NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
        SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
        MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
        PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
        NUM_CORES: CFG_DEFAULT.NUM_CORES,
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
    input logic           [                   1:0] bank_flush_stagger_i,
    input core_slots_t    [                   1:0] bank_slots_i,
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
    input logic                                    wsp_so_i,
    input logic                                    wsp_rsp_valid_i,
    input wsp_rsp_t                                wsp_rsp_i
);

  localparam int unsigned FLUSH_TOTAL = flush_length(CFG);
  localparam int unsigned RUN_WIDTH = $clog2(FLUSH_TOTAL + 1);
  localparam logic [RUN_WIDTH-1:0] FLUSH_RUN = RUN_WIDTH'(FLUSH_TOTAL);
  localparam logic [RUN_WIDTH-1:0] VERIFY_RUN = RUN_WIDTH'(CFG.FLUSH_VERIFY);

`ifdef FLUSH_PROOF
  localparam bit PORT_CONTROLLER = 1'b0;
`else
  localparam bit PORT_CONTROLLER = 1'b1;
`endif

  // sequencer
  logic [1:0] bank_lock;
  logic bank_unlock;
  logic commit;
  scan_ctrl_t scan_ctrl;
  scan_stat_t scan_stat;
  logic [CFG.NUM_CHAINS-1:0] check_vector;
  logic wsp_req_valid;
  logic wsp_req_ready;
  logic wsp_abort;
  logic wsp_rsp_valid;
  logic stand_in_ready;

  // the wrapper port controller, or for the flush rule its stand-in, answers the sequencer; the
  // WIR chain's output is free
  bfs_transition_harness #(
      .CFG            (CFG),
      .PORT_CONTROLLER(PORT_CONTROLLER)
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
      .quiesce_req_o       (),
      .quiesce_ack_i       (quiesce_ack_i),
      .bank_lock_o         (bank_lock),
      .bank_unlock_o       (bank_unlock),
      .commit_o            (commit),
      .commit_bank_o       (),
      .active_i            (active_i),
      .bank_flush_slow_i   (bank_flush_slow_i),
      .bank_quiesce_limit_i(bank_quiesce_limit_i),
      .bank_flush_stagger_i(bank_flush_stagger_i),
      .bank_slots_i        (bank_slots_i),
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
      .wsp_req_valid_o     (wsp_req_valid),
      .wsp_req_ready_o     (wsp_req_ready),
      .wsp_req_o           (),
      .wsp_abort_o         (wsp_abort),
      .wsp_rsp_valid_o     (wsp_rsp_valid),
      .wsp_rsp_o           (),
      .stand_in_req_ready_i(stand_in_ready),
      .stand_in_rsp_valid_i(wsp_rsp_valid_i),
      .stand_in_rsp_i      (wsp_rsp_i),
      .wsp_wrstn_o         (),
      .wsp_select_wir_o    (),
      .wsp_shift_o         (),
      .wsp_capture_o       (),
      .wsp_update_o        (),
      .wsp_si_o            (),
      .wsp_so_i            (wsp_so_i),
      .core_wrap_flush_o   (),
      .wrapper_status_o    (),
      .wir_codes_o         ()
  );

`ifdef FLUSH_PROOF
  // With the port controller and the bank model below, the property-directed run took several
  // times longer, so the flush rule sees the port by its handshake alone: ready while no
  // operation runs, and at most one response, passed or not, for an operation taken and not
  // aborted. The stand-in holds the override high, which only the sequencer's simulation
  // assertions read.
  logic wsp_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wsp_busy_q <= 1'b0;
    end else if (wsp_abort || wsp_rsp_valid) begin
      wsp_busy_q <= 1'b0;
    end else if (wsp_req_valid && wsp_req_ready) begin
      wsp_busy_q <= 1'b1;
    end
  end

  assign stand_in_ready = !wsp_busy_q;

  always_comb begin
    if (rst_n) begin
      assume (!wsp_rsp_valid_i || (wsp_busy_q && !wsp_abort));
      assume (wsp_rsp_i.pass == (wsp_rsp_i.cores == '0));
    end
  end
`else
  assign stand_in_ready = 1'b0;
`endif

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

  // The active copy changes only in the cycle after a commit, as the bank copy does. The
  // weights, budget, quiesce limit and seed count reach no logic of these units, so they are left
  // free, and their registers fall out of the model.
  function automatic scan_cfg_t held_fields();
    scan_cfg_t held;
    held = '1;
    held.weights = '0;
    held.budget = '0;
    held.quiesce_limit = '0;
    held.lbist_seeds = '0;
    return held;
  endfunction

  localparam scan_cfg_t HELD = held_fields();

  logic commit_q;
  scan_cfg_t active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b1;
      active_q <= '0;
    end else begin
      commit_q <= commit;
      active_q <= active_i;
    end
  end

  // The banks hold no code bits beyond the configured cores, and their mode and codes change
  // only by a write, which a locked bank refuses. The flush rule leaves them free, which covers
  // every value a bank can hold.
  localparam wir_codes_t CODE_MASK = wir_codes_t'({WIR_WIDTH * CFG.NUM_CORES{1'b1}});

  always_comb begin
    for (int b = 0; b < 2; b++) assume ((bank_wir_codes_i[b] & ~CODE_MASK) == '0);
  end

`ifndef FLUSH_PROOF
  logic [1:0] bank_locked_q;
  logic [1:0] bank_closed_q;
  mode_e [1:0] bank_mode_q;
  wir_codes_t [1:0] bank_wir_codes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_locked_q <= '0;
      bank_closed_q <= '0;
    end else begin
      bank_locked_q <= (bank_unlock ? '0 : bank_locked_q) | bank_lock;
      bank_closed_q <= bank_locked_q | bank_lock;
    end
  end

  always_ff @(posedge clk) begin
    bank_mode_q <= bank_mode_i;
    bank_wir_codes_q <= bank_wir_codes_i;
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (rst_n && bank_closed_q[b]) begin
        assume (bank_mode_i[b] == bank_mode_q[b]);
        assume (bank_wir_codes_i[b] == bank_wir_codes_q[b]);
      end
    end
  end
`endif

  // L within the specification's limit, and short settings for the flush rule
  always_comb begin
    if (rst_n && !commit_q) assume (((active_i ^ active_q) & HELD) == '0);
    if (rst_n) begin
      assume (active_i.chain_length <= $bits(active_i.chain_length)'(CFG.MAX_CHAIN_LEN));
`ifdef FLUSH_PROOF
      assume (active_i.fill < 8'd2);
      assume (active_i.dead_cycles < 4'd4);
      assume (active_i.group_gap < 4'd4);
      assume (bank_quiesce_limit_i[0] < 8'd4 && bank_quiesce_limit_i[1] < 8'd4);
`endif
    end
  end

  // The chains as each core sees them: a shift moves the core's chains with all four of its
  // enables, zero in on its chains, and the bits on their chain_out leave; any other clock of
  // the core ends its zero runs. A staggered flush shifts the cores on different cycles.
  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS;

  logic [CORES-1:0] core_shift;
  logic [CORES-1:0] core_clocked;
  logic [CORES-1:0] core_flushed;
  logic [RUN_WIDTH-1:0] zero_in_q[CORES];
  logic [RUN_WIDTH-1:0] zero_out_q[CORES];
  logic verified_q;
  logic open_q;

  for (genvar k = 0; k < CORES; k++) begin : g_core
    localparam int unsigned FIRST = k * CFG.NUM_CHAINS / CORES;
    localparam int unsigned LAST = (k + 1) * CFG.NUM_CHAINS / CORES - 1;

    assign core_clocked[k] = core_clock_enable[k*GROUPS+:GROUPS] != '0;
    assign core_shift[k] = core_scan_enable && core_clock_enable[k*GROUPS+:GROUPS] == '1 &&
        chain_in[LAST:FIRST] == '0;
    assign core_flushed[k] = zero_in_q[k] == FLUSH_RUN && zero_out_q[k] == VERIFY_RUN;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        zero_in_q[k]  <= '0;
        zero_out_q[k] <= '0;
      end else if (core_clocked[k] && !core_shift[k]) begin
        zero_in_q[k]  <= '0;
        zero_out_q[k] <= '0;
      end else if (core_shift[k]) begin
        if (zero_in_q[k] != FLUSH_RUN) zero_in_q[k] <= zero_in_q[k] + 1'b1;
        if (chain_out_i[LAST:FIRST] != '0) zero_out_q[k] <= '0;
        else if (zero_out_q[k] != VERIFY_RUN) zero_out_q[k] <= zero_out_q[k] + 1'b1;
      end
    end
  end

  // a flush of every core seen at the core ports since the sequencer last started one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verified_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      if (scan_ctrl.flush_clear) verified_q <= 1'b0;
      else if (core_flushed == '1) verified_q <= 1'b1;
      open_q <= scan_ctrl.open;
    end
  end

  // Outside a session, a stop and the boundary wait the scan control carries neither run nor
  // stop, and scan enable only with hold or a flush shift. No pattern is then in flight, and this
  // lemma makes the two properties after it inductive.
  logic quiet;

  assign quiet = !scan_ctrl.run && !scan_ctrl.stop &&
                 (!scan_ctrl.scan_enable || scan_ctrl.hold || scan_ctrl.flush_shift);

  quiet_a :
  assert property (@(posedge clk) !rst_n || !quiet || (scan_stat.idle && !scan_strobe));

  // pins zero while closed
  pins_closed_a :
  assert property (@(posedge clk) !rst_n || open_q || (!scan_strobe && scan_out == '0));

  // no pin bit, pattern or commit before a verified flush
  pins_after_flush_a :
  assert property (@(posedge clk) !rst_n || !(scan_strobe || scan_out != '0 || scan_ctrl.run ||
                                              commit) || verified_q);

  // commit only at a pattern boundary, with the core at rest
  commit_boundary_a :
  assert property (@(posedge clk) !rst_n || !commit ||
                   (scan_stat.idle && !scan_strobe && core_clock_enable == '0));

  logic unused_outputs;
  assign unused_outputs = ^{lbist_tick, fold_chains, key_tick_take, control_advance};

endmodule
