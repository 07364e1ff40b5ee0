// Committed flips from the arbiter into the window flip planes; they land at the clock edge.
interface cfec_flip_if;
  import cfec_pkg::*;

  // Ports are ordered by bank and part, see flip_port() in the package. All
  // flips of one clock come from decodes read in one slot, so they share a tile.
  localparam int PORTS = BANKS * 2 * COMMIT_BUDGET;

  logic  [PORTS-1:0] valid;
  slot_t [PORTS-1:0] slot;
  row_t  [PORTS-1:0] row;
  row_t  [PORTS-1:0] column;

  modport arbiter(output valid, slot, row, column);
  modport window(input valid, slot, row, column);
endinterface
