module bfs_sram_model
  import tb_mem_pkg::*;
#(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned COL_MUX = 8,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned MAX_FAULTS = tb_mem_pkg::FAULT_SLOTS,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH),
    localparam int unsigned FAULT_INDEX_BITS = $clog2(MAX_FAULTS)
) (
    input  logic                                          clk,
    input  logic                                          en,
    input  logic                                          write,
    input  logic                   [       ADDR_BITS-1:0] addr,
    input  logic                   [           WIDTH-1:0] wdata,
    output logic                   [           WIDTH-1:0] rdata,
    input  bfs_pkg::repair_entry_t [      SPARE_ROWS-1:0] repair_i,
    // fault programming
    input  logic                                          fault_write,
    input  logic                                          fault_clear,
    input  logic                   [FAULT_INDEX_BITS-1:0] fault_index,
    input  sram_fault_t                                   fault_i
);

  localparam int unsigned ROWS = DEPTH / COL_MUX;
  localparam int unsigned BIT_BITS = $clog2(WIDTH);

  typedef struct {
    logic spare;
    int unsigned row;
    int unsigned column;
  } place_t;

  logic [WIDTH-1:0] cells[DEPTH];
  logic [WIDTH-1:0] spare_cells[SPARE_ROWS*COL_MUX];
  sram_fault_t faults[MAX_FAULTS];

  initial begin
    for (int unsigned a = 0; a < DEPTH; a++) cells[a] = '0;
    for (int unsigned a = 0; a < SPARE_ROWS * COL_MUX; a++) spare_cells[a] = '0;
    for (int unsigned f = 0; f < MAX_FAULTS; f++) faults[f] = '0;
    rdata = '0;
  end

  // address fault, then row repair
  function automatic place_t locate(logic [ADDR_BITS-1:0] address);
    place_t place;
    logic [ADDR_BITS-1:0] used;
    logic found;

    used  = address;
    found = 1'b0;
    for (int unsigned f = 0; f < MAX_FAULTS; f++) begin
      if (!found && faults[f].kind == FAULT_ADDRESS && faults[f].address == 16'(address)) begin
        used  = faults[f].target[ADDR_BITS-1:0];
        found = 1'b1;
      end
    end

    place.spare = 1'b0;
    place.row = int'(used) / COL_MUX;
    place.column = int'(used) % COL_MUX;
    found = 1'b0;
    for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
      if (!found && repair_i[k].valid && !repair_i[k].retired && int'(repair_i[k].row) == place.row)
      begin
        place.spare = 1'b1;
        place.row = k;
        found = 1'b1;
      end
    end
    return place;
  endfunction

  function automatic logic on_cell(logic spare, logic [13:0] row, logic [2:0] column,
                                   logic [5:0] bit_index, place_t place, int unsigned b);
    return spare == place.spare && int'(row) == place.row && int'(column) == place.column
        && int'(bit_index) == b;
  endfunction

  function automatic logic [WIDTH-1:0] stored(place_t place);
    if (place.spare) return spare_cells[place.row*COL_MUX+place.column];
    return cells[place.row*COL_MUX+place.column];
  endfunction

  task automatic store(place_t place, logic [WIDTH-1:0] word);
    if (place.spare) spare_cells[place.row*COL_MUX+place.column] = word;
    else cells[place.row*COL_MUX+place.column] = word;
  endtask

  function automatic logic in_memory(place_t place);
    return place.spare ? place.row < SPARE_ROWS : place.row < ROWS;
  endfunction

  always @(posedge clk) begin
    place_t place;
    place_t victim;
    logic [WIDTH-1:0] old_word;
    logic [WIDTH-1:0] new_word;
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] victim_word;
    logic changed;
    logic [BIT_BITS-1:0] victim_bit;

    if (en) begin
      place = locate(addr);
      old_word = stored(place);

      if (!write) begin
        read_word = old_word;
        for (int unsigned b = 0; b < WIDTH; b++) begin
          for (int f = MAX_FAULTS - 1; f >= 0; f--) begin
            if (faults[f].kind == FAULT_STUCK && on_cell(
                    faults[f].spare, faults[f].row, faults[f].column, faults[f].bit_index, place, b
                ))
              read_word[b] = faults[f].value;
          end
        end
        rdata <= read_word;
      end else begin
        new_word = wdata;
        for (int unsigned b = 0; b < WIDTH; b++) begin
          for (int unsigned f = 0; f < MAX_FAULTS; f++) begin
            if (on_cell(
                    faults[f].spare, faults[f].row, faults[f].column, faults[f].bit_index, place, b
                )) begin
              if (faults[f].kind == FAULT_STUCK) new_word[b] = old_word[b];
              if (faults[f].kind == FAULT_TRANSITION && old_word[b] != wdata[b]
                  && wdata[b] == faults[f].value)
                new_word[b] = old_word[b];
            end
          end
        end
        store(place, new_word);

        // coupling faults act on the values written, in fault index order
        for (int unsigned f = 0; f < MAX_FAULTS; f++) begin
          if (faults[f].kind inside {FAULT_INVERSION, FAULT_IDEMPOTENT}) begin
            changed = 1'b0;
            for (int unsigned b = 0; b < WIDTH; b++) begin
              if (on_cell(
                      faults[f].aggressor_spare,
                      faults[f].aggressor_row,
                      faults[f].aggressor_column,
                      faults[f].aggressor_bit,
                      place,
                      b
                  ) && old_word[b] != new_word[b] && new_word[b] == faults[f].rising)
                changed = 1'b1;
            end
            victim.spare = faults[f].spare;
            victim.row = int'(faults[f].row);
            victim.column = int'(faults[f].column);
            if (changed && in_memory(
                    victim
                ) && victim.column < COL_MUX && int'(faults[f].bit_index) < WIDTH) begin
              victim_word = stored(victim);
              victim_bit  = faults[f].bit_index[BIT_BITS-1:0];
              if (faults[f].kind == FAULT_INVERSION)
                victim_word[victim_bit] = !victim_word[victim_bit];
              else victim_word[victim_bit] = faults[f].value;
              store(victim, victim_word);
            end
          end
        end
      end
    end

    if (fault_clear) begin
      for (int unsigned f = 0; f < MAX_FAULTS; f++) faults[f] <= '0;
    end else if (fault_write) begin
      faults[fault_index] <= fault_i;
    end
  end

endmodule
