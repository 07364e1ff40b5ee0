// Committed decodes from the arbiter into the syndrome store; updates land at the clock edge.
interface cfec_commit_if;
  import cfec_pkg::*;

  localparam int CROSS_PORTS = BANKS * 2 * COMMIT_BUDGET;  // same order as cfec_flip_if

  // Own updates, into the entry each lane read
  logic [BANKS-1:0][ENGINE_LANES-1:0] own_valid;
  synd_t [BANKS-1:0][ENGINE_LANES-1:0] own_syndrome;
  store_t [BANKS-1:0] own_store;
  logic [2:0] own_tile;

  // Crossing updates
  logic [CROSS_PORTS-1:0] cross_valid;
  store_t [CROSS_PORTS-1:0] cross_store;
  row_t [CROSS_PORTS-1:0] cross_entry;
  synd_t [CROSS_PORTS-1:0] cross_syndrome;

  // Touched flags of the entries one earlier read per bank, all updates that
  // have landed or land at this edge included
  logic lookup_parity;  // bit 3 of the slot index of the read
  logic [2:0] lookup_tile;
  store_t [BANKS-1:0] lookup_store;
  logic [BANKS-1:0][ENGINE_LANES-1:0] lookup_touched;

  // Bank 0 column-part flip into W0
  logic w0_flip;
  slot_t w0_slot;

  modport arbiter(
      output own_valid, own_syndrome, own_store, own_tile, cross_valid, cross_store,
      output cross_entry, cross_syndrome, lookup_parity, lookup_tile, lookup_store, w0_flip,
      output w0_slot,
      input lookup_touched
  );
  modport store(
      input own_valid, own_syndrome, own_store, own_tile, cross_valid, cross_store, cross_entry,
      input cross_syndrome, lookup_parity, lookup_tile, lookup_store,
      output lookup_touched
  );
  modport scheduler(input w0_flip, w0_slot);
endinterface
