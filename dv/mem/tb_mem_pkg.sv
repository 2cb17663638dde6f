package tb_mem_pkg;

  localparam int unsigned FAULT_SLOTS = 8;

  typedef enum logic [2:0] {
    FAULT_NONE = 3'd0,
    FAULT_STUCK = 3'd1,
    FAULT_TRANSITION = 3'd2,
    FAULT_INVERSION = 3'd3,
    FAULT_IDEMPOTENT = 3'd4,
    FAULT_ADDRESS = 3'd5
  } fault_kind_e;

  // victim cell, aggressor cell and address pair; row holds the spare index when spare is set
  typedef struct packed {
    fault_kind_e kind;
    logic spare;
    logic [13:0] row;
    logic [2:0] column;
    logic [5:0] bit_index;
    logic value;
    logic aggressor_spare;
    logic [13:0] aggressor_row;
    logic [2:0] aggressor_column;
    logic [5:0] aggressor_bit;
    logic rising;
    logic [15:0] address;
    logic [15:0] target;
  } sram_fault_t;

endpackage
