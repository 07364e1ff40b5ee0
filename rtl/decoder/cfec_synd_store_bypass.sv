// Commit updates landing this clock on the entries that one bank reads and looks up.
module cfec_synd_store_bypass
  import cfec_pkg::*;
#(
    localparam int PARTS = 2,
    localparam int CROSS_PORTS = BANKS * PARTS * COMMIT_BUDGET
) (
    input store_t       read_store,
    input logic   [2:0] read_tile,
    input store_t       lookup_store,
    input logic   [2:0] lookup_tile,

    input logic   [BANKS-1:0][ENGINE_LANES-1:0] own_valid,
    input synd_t  [BANKS-1:0][ENGINE_LANES-1:0] own_syndrome,
    input store_t [BANKS-1:0]                   own_store,
    input logic   [      2:0]                   own_tile,

    input logic   [CROSS_PORTS-1:0] cross_valid,
    input store_t [CROSS_PORTS-1:0] cross_store,
    input row_t   [CROSS_PORTS-1:0] cross_entry,
    input synd_t  [CROSS_PORTS-1:0] cross_syndrome,

    output synd_t [ENGINE_LANES-1:0] read_updates,  // XOR into the registered entries
    output logic  [ENGINE_LANES-1:0] lookup_hits
);

  // OWN UPDATES
  logic  [ENGINE_LANES-1:0] read_own_valid;
  synd_t [ENGINE_LANES-1:0] read_own_syndrome;
  logic  [ENGINE_LANES-1:0] lookup_own_valid;

  always_comb begin
    read_own_valid = '0;
    read_own_syndrome = '0;
    lookup_own_valid = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (own_store[bank] == read_store) begin
        read_own_valid |= own_valid[bank];
        read_own_syndrome |= own_syndrome[bank];
      end
      if (own_store[bank] == lookup_store) begin
        lookup_own_valid |= own_valid[bank];
      end
    end
  end

  // CROSSING PORTS
  // The ports are taken per part in the same way as in the store slot, so the
  // sums below equal those of the entries. Selecting here by the store that
  // the bank reads keeps the commit path clear of the store and tile muxes.
  logic  [PARTS-1:0][COMMIT_BUDGET-1:0] read_port_valid;
  row_t  [PARTS-1:0][COMMIT_BUDGET-1:0] read_port_entry;
  synd_t [PARTS-1:0][COMMIT_BUDGET-1:0] read_port_syndrome;
  logic  [PARTS-1:0][COMMIT_BUDGET-1:0] lookup_port_valid;
  row_t  [PARTS-1:0][COMMIT_BUDGET-1:0] lookup_port_entry;

  always_comb begin
    read_port_valid = '0;
    read_port_entry = '0;
    read_port_syndrome = '0;
    lookup_port_valid = '0;
    lookup_port_entry = '0;
    for (int part = 0; part < PARTS; part++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int index = 0; index < COMMIT_BUDGET; index++) begin
          if (cross_store[flip_port(bank, part, index)] == read_store) begin
            read_port_valid[part][index] |= cross_valid[flip_port(bank, part, index)];
            read_port_entry[part][index] |= cross_entry[flip_port(bank, part, index)];
            read_port_syndrome[part][index] |= cross_syndrome[flip_port(bank, part, index)];
          end
          if (cross_store[flip_port(bank, part, index)] == lookup_store) begin
            lookup_port_valid[part][index] |= cross_valid[flip_port(bank, part, index)];
            lookup_port_entry[part][index] |= cross_entry[flip_port(bank, part, index)];
          end
        end
      end
    end
  end

  // LANE SUMS
  localparam int SOURCES = 1 + PARTS * COMMIT_BUDGET;

  for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
    row_t read_entry;
    row_t lookup_entry;
    synd_t [SOURCES-1:0] read_terms;
    logic [SOURCES-1:0] lookup_terms;

    assign read_entry   = row_t'(int'(read_tile) * ENGINE_LANES + lane);
    assign lookup_entry = row_t'(int'(lookup_tile) * ENGINE_LANES + lane);

    always_comb begin
      read_terms[0] = read_own_valid[lane] && own_tile == read_tile ? read_own_syndrome[lane] : '0;
      lookup_terms[0] = lookup_own_valid[lane] && own_tile == lookup_tile;
      for (int part = 0; part < PARTS; part++) begin
        for (int index = 0; index < COMMIT_BUDGET; index++) begin
          read_terms[1+part*COMMIT_BUDGET+index] = read_port_valid[part][index]
              && read_port_entry[part][index] == read_entry ? read_port_syndrome[part][index] : '0;
          lookup_terms[1+part*COMMIT_BUDGET+index] = lookup_port_valid[part][index]
              && lookup_port_entry[part][index] == lookup_entry;
        end
      end
    end

    always_comb begin
      for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
        logic [SOURCES-1:0] column;
        for (int source = 0; source < SOURCES; source++) begin
          column[source] = read_terms[source][bit_index];
        end
        read_updates[lane][bit_index] = ^column;
      end
    end

    assign lookup_hits[lane] = |lookup_terms;
  end

endmodule
