// Bank selects of the syndrome store reads and touched lookups, with the read registers.
module cfec_synd_store_read
  import cfec_pkg::*;
(
    input logic clk,

    input logic               advance,
    input logic   [BANKS-1:0] bank_read,
    input store_t [BANKS-1:0] bank_store,
    input store_t [BANKS-1:0] lookup_store,

    input synd_t [STORES-1:0][ENGINE_LANES-1:0] tile_syndromes,
    input logic  [STORES-1:0][ENGINE_LANES-1:0] tile_touched,
    input synd_t [ BANKS-1:0][ENGINE_LANES-1:0] read_updates,
    input logic  [ BANKS-1:0][ENGINE_LANES-1:0] lookup_hits,

    output synd_t [BANKS-1:0][ENGINE_LANES-1:0] read_syndromes,
    output logic  [BANKS-1:0][ENGINE_LANES-1:0] lookup_touched
);

  // BANK SELECTS
  // The tile and store selects take registered entries and flags, and the
  // commits of this clock are XORed or ORed in after them. This keeps the
  // select muxes off the path from the commit port.
  synd_t [BANKS-1:0][ENGINE_LANES-1:0] bank_syndromes;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_syndromes[bank] = tile_syndromes[bank_store[bank]] ^ read_updates[bank];
    assign lookup_touched[bank] = tile_touched[lookup_store[bank]] | lookup_hits[bank];
  end

  // READ REGISTERS
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (advance && bank_read[bank]) begin
        read_syndromes[bank] <= bank_syndromes[bank];
      end
    end
  end

endmodule
