// Routing between the physical slots and the bank roles of the window.
module cfec_window_xbar
  import cfec_pkg::*;
(
    input logic rst_n,

    cfec_flip_if.window flips,

    output logic [TILES-1:0]                    flip_tile,
    output logic [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_valid,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_row,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_column,
    output logic [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_valid,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_row,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_column,

    input  logic [BANKS-1:0][       SLOTS-1:0]        newer_select,       // one-hot per bank
    input  logic [BANKS-1:0][       SLOTS-1:0]        older_select,       // one-hot per bank
    input  logic [SLOTS-1:0][ENGINE_LANES-1:0][N-1:0] slot_row_marks,
    input  logic [SLOTS-1:0][ENGINE_LANES-1:0][N-1:0] slot_column_marks,
    output logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_row_marks,
    output logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_column_marks,

    input  logic [         SLOTS-1:0][ROWS_PER_WRITE-1:0][N-1:0] slot_drain_flips,
    output logic [ROWS_PER_WRITE-1:0][             N-1:0]        drain_flips
);

  localparam int LANE_BITS = $clog2(ENGINE_LANES);

  // COMMIT TILE
  // Every flip of a clock comes from one read slot, so the tile is taken from
  // the entry coordinate of whichever ports are valid.
  logic [FLIP_PORTS-1:0] flip_valid;

  assign flip_valid = rst_n ? flips.valid : '0;

  always_comb begin
    flip_tile = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        int row_port;
        int column_port;
        row_port = flip_port(bank, FLIP_ROW_PART, index);
        column_port = flip_port(bank, FLIP_COLUMN_PART, index);
        if (flip_valid[row_port]) begin
          flip_tile |= TILES'(1) << (flips.row[row_port] >> LANE_BITS);
        end
        if (flip_valid[column_port]) begin
          flip_tile |= TILES'(1) << (flips.column[column_port] >> LANE_BITS);
        end
      end
    end
  end

  // FLIPS BY SLOT
  // A slot is the newer block of at most one bank and the older block of at
  // most one bank, so each of its flip inputs merges one port per bank.
  always_comb begin
    row_flip_valid = '0;
    row_flip_row = '0;
    row_flip_column = '0;
    column_flip_valid = '0;
    column_flip_row = '0;
    column_flip_column = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int index = 0; index < COMMIT_BUDGET; index++) begin
          int row_port;
          int column_port;
          row_port = flip_port(bank, FLIP_ROW_PART, index);
          column_port = flip_port(bank, FLIP_COLUMN_PART, index);
          if (flip_valid[row_port] && flips.slot[row_port] == slot_t'(slot)) begin
            row_flip_valid[slot][index] = 1'b1;
            row_flip_row[slot][index] |= flips.row[row_port];
            row_flip_column[slot][index] |= flips.column[row_port];
          end
          if (flip_valid[column_port] && flips.slot[column_port] == slot_t'(slot)) begin
            column_flip_valid[slot][index] = 1'b1;
            column_flip_row[slot][index] |= flips.row[column_port];
            column_flip_column[slot][index] |= flips.column[column_port];
          end
        end
      end
    end
  end

  // LOOKUPS BY BANK
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_row_marks[bank] = '0;
      bank_column_marks[bank] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (newer_select[bank][slot]) begin
          bank_row_marks[bank] |= slot_row_marks[slot];
        end
        if (older_select[bank][slot]) begin
          bank_column_marks[bank] |= slot_column_marks[slot];
        end
      end
    end
  end

  // DRAIN
  always_comb begin
    drain_flips = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      drain_flips |= slot_drain_flips[slot];
    end
  end

endmodule
