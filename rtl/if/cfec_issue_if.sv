// Issue slot and pair mapping from the scheduler to the store, window and banks.
interface cfec_issue_if;
  import cfec_pkg::*;

  logic advance;  // this clock is an issue slot, decoder pipelines move
  logic [3:0] slot_index;  // 0 to 15 within the interval
  logic [2:0] tile;  // issue clock k
  logic [BANKS-1:0] bank_read;  // bank b reads in this slot
  store_t [BANKS-1:0] bank_store;  // physical store of pair b
  slot_t [BANKS-1:0] bank_newer;  // physical slot of W(b+1)
  slot_t [BANKS-1:0] bank_older;  // physical slot of W(b)

  modport scheduler(
      output advance, slot_index, tile, bank_read, bank_store, bank_newer, bank_older
  );
  modport follower(input advance, slot_index, tile, bank_read, bank_store, bank_newer, bank_older);
endinterface
