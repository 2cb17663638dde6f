module bfs_repair_slots #(
    parameter bfs_pkg::cfg_t CFG = bfs_pkg::CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    // repair area words as the key store reads them at boot
    input logic word_valid_i,
    input logic [$clog2(bfs_pkg::REPAIR_SLOTS)-1:0] word_slot_i,
    input logic [$clog2(bfs_pkg::REPAIR_SLOT_WORDS)-1:0] word_index_i,
    input logic [bfs_pkg::OTP_DATA_WIDTH-1:0] word_i,
    // corrections and verdicts of the slot records
    input logic error_valid_i,
    input logic [$clog2(bfs_pkg::REPAIR_SLOTS)-1:0] error_slot_i,
    input logic [$clog2(
bfs_pkg::record_bytes(CFG)/bfs_pkg::RS_CHIEN_POSITIONS+1
)-1:0] error_group_i,
    input logic [bfs_pkg::RS_CHIEN_POSITIONS-1:0][bfs_pkg::GF_WIDTH-1:0] error_i,
    input logic verdict_valid_i,
    input logic [$clog2(bfs_pkg::REPAIR_SLOTS)-1:0] verdict_slot_i,
    input logic verdict_failed_i,
    // a buffer still waits for its verdict, so the next slot of its parity must wait
    output logic [bfs_pkg::REPAIR_SLOT_BUFFERS-1:0] busy_o,
    // every slot read and decided
    input logic finish_i,
    input logic program_valid_i,
    input logic program_error_i,
    input logic [bfs_pkg::OTP_ADDR_WIDTH-1:0] program_addr_i,
    input logic [bfs_pkg::OTP_DATA_WIDTH-1:0] program_wdata_i,
    output bfs_pkg::slot_state_e [bfs_pkg::REPAIR_SLOTS-1:0] slot_state_o,
    output logic boot_valid_o,
    output bfs_pkg::repair_entry_t [bfs_pkg::repair_entries(CFG)-1:0] boot_entries_o,
    output logic boot_none_o,
    output logic repair_fault_o,
    output logic [$clog2(bfs_pkg::REPAIR_SLOTS)-1:0] boot_slot_o
);

  import bfs_pkg::*;

  localparam int unsigned ENTRIES = repair_entries(CFG);
  localparam int unsigned ENTRY_BYTES = ENTRIES * REPAIR_ENTRY_WIDTH / GF_WIDTH;
  localparam int unsigned WORD_BYTES = OTP_DATA_WIDTH / GF_WIDTH;
  localparam int unsigned DATA_WORDS = (ENTRY_BYTES + WORD_BYTES - 1) / WORD_BYTES;
  localparam int unsigned SLOT_WIDTH = unsigned'($clog2(REPAIR_SLOTS));
  localparam int unsigned WORD_WIDTH = unsigned'($clog2(REPAIR_SLOT_WORDS));
  localparam int unsigned GROUP_WIDTH = unsigned'($clog2(
      record_bytes(CFG) / RS_CHIEN_POSITIONS + 1
  ));
  localparam logic [WORD_WIDTH-1:0] SEAL_WORD = WORD_WIDTH'(REPAIR_SLOT_WORDS - 1);
  // two buffers, because the next slot's words arrive while this one is still corrected
  localparam int unsigned BUFFERS = REPAIR_SLOT_BUFFERS;

  typedef logic [ENTRY_BYTES-1:0][GF_WIDTH-1:0] entry_bytes_t;
  typedef logic [OTP_ADDR_WIDTH-WORD_WIDTH-1:0] row_t;

  localparam row_t FIRST_ROW = OTP_REPAIR_BASE[OTP_ADDR_WIDTH-1:WORD_WIDTH];

  function automatic logic sealed(logic [OTP_DATA_WIDTH-1:0] seal);
    return word_ones(seal) >= WORD_ONES_WIDTH'(REPAIR_SEAL_THRESHOLD);
  endfunction

  logic         [OTP_DATA_WIDTH-1:0] seal_q       [REPAIR_SLOTS];
  logic         [  REPAIR_SLOTS-1:0] used_q;
  slot_state_e  [  REPAIR_SLOTS-1:0] state_q;
  entry_bytes_t                      buffer_q     [     BUFFERS];
  logic         [       BUFFERS-1:0] busy_q;
  entry_bytes_t                      best_q;
  logic         [    SLOT_WIDTH-1:0] best_slot_q;
  logic                              found_q;
  logic                              fault_seen_q;
  logic                              boot_valid_q;
  logic                              boot_none_q;
  logic                              fault_q;

  // seal words and written slots, from the boot reads and every later program
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < REPAIR_SLOTS; slot++) begin
        seal_q[slot] <= '0;
      end
      used_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < REPAIR_SLOTS; slot++) begin
        if (word_valid_i && word_slot_i == SLOT_WIDTH'(slot)) begin
          if (word_index_i == SEAL_WORD) begin
            seal_q[slot] <= seal_q[slot] | word_i;
          end
          if (|word_i) begin
            used_q[slot] <= 1'b1;
          end
        end
        // bits of a failed program are unknown, so its slot is torn and never sealed by it
        if ((program_valid_i || program_error_i) &&
            program_addr_i[OTP_ADDR_WIDTH-1:WORD_WIDTH] == FIRST_ROW + row_t'(slot)) begin
          if (program_valid_i && program_addr_i[WORD_WIDTH-1:0] == SEAL_WORD) begin
            seal_q[slot] <= seal_q[slot] | program_wdata_i;
          end
          if (program_error_i || |program_wdata_i) begin
            used_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {REPAIR_SLOTS{SLOT_BLANK}};
    end else begin
      for (int unsigned slot = 0; slot < REPAIR_SLOTS; slot++) begin
        state_q[slot] <= sealed(seal_q[slot]) ? SLOT_SEALED : used_q[slot] ? SLOT_TORN : SLOT_BLANK;
      end
    end
  end

  // slot records, raw from the reads, then corrected in place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        buffer_q[buffer] <= '0;
      end
    end else begin
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        for (int unsigned b = 0; b < ENTRY_BYTES; b++) begin
          if (word_valid_i && word_slot_i[0] == buffer[0]
              && word_index_i == WORD_WIDTH'(b / WORD_BYTES)) begin
            buffer_q[buffer][b] <= word_i[OTP_DATA_WIDTH-1-GF_WIDTH*(b%WORD_BYTES)-:GF_WIDTH];
          end
          if (error_valid_i && error_slot_i[0] == buffer[0]
              && error_group_i == GROUP_WIDTH'(b / RS_CHIEN_POSITIONS)) begin
            buffer_q[buffer][b] <= buffer_q[buffer][b] ^ error_i[b%RS_CHIEN_POSITIONS];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        if (word_valid_i && word_slot_i[0] == buffer[0] && word_index_i == '0) begin
          busy_q[buffer] <= 1'b1;
        end else if (verdict_valid_i && verdict_slot_i[0] == buffer[0]) begin
          busy_q[buffer] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q;

  // Slots arrive in rising order, so the last sealed slot that decodes is the highest. A sealed
  // slot that fails above it raises the fault.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q       <= '0;
      best_slot_q  <= '0;
      found_q      <= 1'b0;
      fault_seen_q <= 1'b0;
    end else if (verdict_valid_i && state_q[verdict_slot_i] == SLOT_SEALED) begin
      if (verdict_failed_i) begin
        fault_seen_q <= 1'b1;
      end else begin
        best_q       <= buffer_q[verdict_slot_i[0]];
        best_slot_q  <= verdict_slot_i;
        found_q      <= 1'b1;
        fault_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_valid_q <= 1'b0;
      boot_none_q  <= 1'b0;
      fault_q      <= 1'b0;
    end else begin
      boot_valid_q <= finish_i && found_q;
      boot_none_q  <= finish_i && !found_q;
      if (finish_i && fault_seen_q) begin
        fault_q <= 1'b1;
      end
    end
  end

  // entry i is data bytes 2i and 2i + 1
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    assign boot_entries_o[entry] = repair_entry_t'({best_q[2*entry], best_q[2*entry+1]});
  end

  assign slot_state_o   = state_q;
  assign boot_valid_o   = boot_valid_q;
  assign boot_none_o    = boot_none_q;
  assign boot_slot_o    = best_slot_q;
  assign repair_fault_o = fault_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (record_words(CFG) < REPAIR_SLOT_WORDS)
    else $fatal(1, "a slot record must leave the last word of its slot to the seal");
    assert (ENTRY_BYTES <= RECORD_DATA_BYTES)
    else $fatal(1, "the repair entries must fit the data bytes of one record");
    assert (DATA_WORDS <= record_words(CFG));
  end

  // the seal of a slot is read before its record is decided
  logic [REPAIR_SLOTS-1:0] seal_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_read_q <= '0;
    end else if (word_valid_i && word_index_i == SEAL_WORD) begin
      seal_read_q[word_slot_i] <= 1'b1;
    end
  end

  buffer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid_i && word_index_i == '0 |-> !busy_q[word_slot_i[0]]);
  seal_before_verdict_a :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid_i |-> seal_read_q[verdict_slot_i]);

  correction_after_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid_i |-> seal_read_q[error_slot_i])
  else $error("correction for a slot not yet read");
  // one outcome per boot
  logic finished_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_q <= 1'b0;
    end else if (finish_i) begin
      finished_q <= 1'b1;
    end
  end

  boot_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n) finish_i |=> $onehot(
      {boot_valid_o, boot_none_o}
  ))
  else $error("boot ended without exactly one repair outcome");

  single_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n) finish_i |-> !finished_q)
  else $error("repair outcome given twice");

  cp_boot_repair_loaded :
  cover property (@(posedge clk) disable iff (!rst_n) boot_valid_o && !repair_fault_o);
  cp_boot_repair_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) boot_valid_o && repair_fault_o);
  cp_boot_repair_none :
  cover property (@(posedge clk) disable iff (!rst_n) boot_none_o);
  // slot states as the boot leaves them
  logic boot_blank_slot;
  logic boot_torn_slot;

  always_comb begin
    boot_blank_slot = 1'b0;
    boot_torn_slot  = 1'b0;
    for (int unsigned slot = 0; slot < REPAIR_SLOTS; slot++) begin
      if (state_q[slot] == SLOT_BLANK) boot_blank_slot = 1'b1;
      if (state_q[slot] == SLOT_TORN) boot_torn_slot = 1'b1;
    end
  end

  cp_boot_slot_blank :
  cover property (@(posedge clk) disable iff (!rst_n) finish_i && boot_blank_slot);

  cp_boot_slot_torn :
  cover property (@(posedge clk) disable iff (!rst_n) finish_i && boot_torn_slot);

  program_reports_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(program_valid_i && program_error_i));

  cp_slot_torn_by_failed_program :
  cover property (@(posedge clk) disable iff (!rst_n) finished_q && program_error_i ##2 $changed(
      state_q
  ));

  cp_slot_state_from_program :
  cover property (@(posedge clk) disable iff (!rst_n) finished_q && program_valid_i ##2 $changed(
      state_q
  ));
`endif

endmodule
