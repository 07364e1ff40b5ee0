// Committed flips from the arbiter into the window flip planes; they land at the clock edge.
interface cfec_flip_if;
  import cfec_pkg::*;

  // Ports are ordered by bank and part, see flip_port() in the package. All
  // flips of one clock come from decodes read in one slot, so they share a tile.
  localparam int PORTS = BANKS * 2 * COMMIT_BUDGET;

  logic [PORTS-1:0] valid;
  slot_t [PORTS-1:0] slot;
  row_t [PORTS-1:0] row;
  row_t [PORTS-1:0] column;

  // The same flips from registers, merged by window slot. They are held from
  // the issue slot before and land at the end of the next issue slot.
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_row;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_column;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_row;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_column;
  logic [2:0] tile;

  modport arbiter(
      output valid, slot, row, column,
      output row_flip_valid, row_flip_row, row_flip_column,
      output column_flip_valid, column_flip_row, column_flip_column, tile
  );
  modport window(
      input valid, slot, row, column,
      input row_flip_valid, row_flip_row, row_flip_column,
      input column_flip_valid, column_flip_row, column_flip_column, tile
  );
endinterface
