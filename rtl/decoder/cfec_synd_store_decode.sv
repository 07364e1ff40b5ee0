// Store and tile decode of the commits, fill roles, clears and reads.
module cfec_synd_store_decode
  import cfec_pkg::*;
#(
    localparam int PARTS = 2,
    localparam int CROSS_PORTS = BANKS * PARTS * COMMIT_BUDGET
) (
    input logic   fill_valid,
    input store_t accumulator_store,
    input store_t leading_store,
    input logic   clear,
    input store_t clear_store,

    input logic               advance,
    input logic               slot_parity,  // bit 3 of the slot index
    input logic   [      2:0] tile,
    input logic   [BANKS-1:0] bank_read,
    input store_t [BANKS-1:0] bank_store,

    input store_t [      BANKS-1:0] own_store,
    input logic   [            2:0] own_tile,
    input store_t [CROSS_PORTS-1:0] cross_store,

    output logic [STORES-1:0][BANKS-1:0] own_select,
    output logic [STORES-1:0][PARTS-1:0][BANKS-1:0][COMMIT_BUDGET-1:0] cross_select,
    output logic [STORES-1:0] accumulate,
    output logic [STORES-1:0] lead,
    output logic [STORES-1:0] store_clear,
    output logic [STORES-1:0][1:0] read_clear,  // a bank reads the store, per parity
    output logic [TILES-1:0] own_tile_select,  // one-hot
    output logic [TILES-1:0] read_tile  // one-hot
);

  // STORE DECODE
  logic [STORES-1:0][BANKS-1:0] bank_select;

  always_comb begin
    for (int store = 0; store < STORES; store++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        own_select[store][bank] = own_store[bank] == store_t'(store);
        for (int part = 0; part < PARTS; part++) begin
          for (int index = 0; index < COMMIT_BUDGET; index++) begin
            cross_select[store][part][bank][index] = cross_store[flip_port(bank, part, index)] ==
                store_t'(store);
          end
        end
      end
    end
  end

  always_comb begin
    for (int store = 0; store < STORES; store++) begin
      logic store_read;
      store_read = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_select[store][bank] = bank_store[bank] == store_t'(store);
        store_read |= advance && bank_read[bank] && bank_select[store][bank];
      end
      accumulate[store] = fill_valid && accumulator_store == store_t'(store);
      lead[store] = fill_valid && leading_store == store_t'(store);
      store_clear[store] = clear && clear_store == store_t'(store);
      read_clear[store][0] = store_read && !slot_parity;
      read_clear[store][1] = store_read && slot_parity;
    end
  end

  // TILE DECODE
  assign own_tile_select = TILES'(1) << own_tile;
  assign read_tile = TILES'(1) << tile;

endmodule
