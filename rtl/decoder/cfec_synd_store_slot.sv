// Syndromes and touched flags of one store, with its commit decode and tile views.
module cfec_synd_store_slot
  import cfec_pkg::*;
#(
    localparam int PARTS = 2,
    localparam int CROSS_PORTS = BANKS * PARTS * COMMIT_BUDGET
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic  [BANKS-1:0]                   own_select,         // banks whose own store this is
    input logic  [BANKS-1:0][ENGINE_LANES-1:0] bank_own_valid,
    input synd_t [BANKS-1:0][ENGINE_LANES-1:0] bank_own_syndrome,
    input logic  [TILES-1:0]                   own_tile,           // one-hot

    input logic  [PARTS-1:0][BANKS-1:0][COMMIT_BUDGET-1:0] cross_select,  // ports aimed at this store
    input logic [CROSS_PORTS-1:0] cross_valid,
    input row_t [CROSS_PORTS-1:0] cross_entry,
    input synd_t [CROSS_PORTS-1:0] cross_syndrome,

    input logic                         accumulate,        // takes the column contributions
    input logic                         lead,              // takes the row syndromes
    input logic  [WRITES_PER_BLOCK-1:0] fill_write,        // one-hot row group
    input synd_t [  ROWS_PER_WRITE-1:0] row_syndromes,
    input synd_t [               N-1:0] column_syndromes,
    input logic                         clear,

    input logic [TILES-1:0] read_tile,     // one-hot
    input logic [      2:0] read_index,
    input logic [      1:0] read_clear,    // a bank reads this store, per parity
    input logic [      2:0] lookup_index,
    input logic             lookup_parity,

    output synd_t [           N-1:0] syndromes,
    output logic                     zero,
    output synd_t [ENGINE_LANES-1:0] tile_syndromes,
    output logic  [ENGINE_LANES-1:0] tile_touched
);

  // OWN UPDATES
  logic [ENGINE_LANES-1:0] own_valid;
  synd_t [ENGINE_LANES-1:0] own_syndrome;
  logic [N-1:0] own_hits;

  always_comb begin
    own_valid = '0;
    own_syndrome = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      own_valid |= own_select[bank] ? bank_own_valid[bank] : '0;
      own_syndrome |= own_select[bank] ? bank_own_syndrome[bank] : '0;
    end
  end

  always_comb begin
    own_hits = '0;
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      for (int tile = 0; tile < TILES; tile++) begin
        row_t entry;
        entry = row_t'(tile * ENGINE_LANES + lane);
        if (own_valid[lane]) begin
          own_hits[entry] = own_tile[tile];
        end
      end
    end
  end

  // CROSSING UPDATES
  // No two banks send the same part to one store, so each part takes one bank
  // group by AND-OR before its entries are decoded. Every port carries its own
  // copy of the store number, and each copy selects only its own port.
  logic [PARTS-1:0][COMMIT_BUDGET-1:0] port_valid;
  row_t [PARTS-1:0][COMMIT_BUDGET-1:0] port_entry;
  synd_t [PARTS-1:0][COMMIT_BUDGET-1:0] port_syndrome;
  logic [PARTS*COMMIT_BUDGET-1:0][N-1:0] cross_hits;

  always_comb begin
    port_valid = '0;
    port_entry = '0;
    port_syndrome = '0;
    for (int part = 0; part < PARTS; part++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int index = 0; index < COMMIT_BUDGET; index++) begin
          if (cross_select[part][bank][index]) begin
            port_valid[part][index] |= cross_valid[flip_port(bank, part, index)];
            port_entry[part][index] |= cross_entry[flip_port(bank, part, index)];
            port_syndrome[part][index] |= cross_syndrome[flip_port(bank, part, index)];
          end
        end
      end
    end
  end

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        cross_hits[part*COMMIT_BUDGET+index] =
            port_valid[part][index] ? N'(1) << port_entry[part][index] : '0;
      end
    end
  end

  // CROSSING FAN-OUT
  // A port syndrome is gated per tile before it reaches the entries, so that
  // no net of the commit path drives more than one tile of entries.
  synd_t [PARTS*COMMIT_BUDGET-1:0][TILES-1:0] tile_port_syndromes;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        for (int tile = 0; tile < TILES; tile++) begin
          tile_port_syndromes[part*COMMIT_BUDGET+index][tile] =
              port_entry[part][index][ROW_W-1-:3] == 3'(tile) ? port_syndrome[part][index] : '0;
        end
      end
    end
  end

  // ENTRIES
  logic [N-1:0] lookup_flags;

  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    localparam int TILE = entry / ENGINE_LANES;
    localparam int LANE = entry % ENGINE_LANES;
    localparam int GROUP = entry / ROWS_PER_WRITE;
    localparam int OFFSET = entry % ROWS_PER_WRITE;

    logic [PARTS*COMMIT_BUDGET-1:0] entry_cross_hits;
    synd_t [PARTS*COMMIT_BUDGET-1:0] entry_cross_syndromes;
    synd_t fill_syndrome;
    logic [1:0] touched;

    for (genvar port = 0; port < PARTS * COMMIT_BUDGET; port++) begin : g_port
      assign entry_cross_hits[port] = cross_hits[port][entry];
      assign entry_cross_syndromes[port] = tile_port_syndromes[port][TILE];
    end

    assign fill_syndrome = (accumulate ? column_syndromes[entry] : '0)
        ^ (lead && fill_write[GROUP] ? row_syndromes[OFFSET] : '0);

    cfec_synd_store_entry u_entry (
        .clk             (clk),
        .rst_n           (rst_n),
        .update_hits     ({entry_cross_hits, own_hits[entry]}),
        .update_syndromes({entry_cross_syndromes, own_syndrome[LANE]}),
        .fill_syndrome   (fill_syndrome),
        .clear           (clear),
        .touched_clear   (read_clear & {2{read_tile[TILE]}}),
        .syndrome        (syndromes[entry]),
        .touched         (touched)
    );

    assign lookup_flags[entry] = touched[lookup_parity];
  end

  // ZERO FLAG
  // Loaded from the entry registers in issue slots only, so that in slot s it
  // shows the store as the read of slot s-2 saw it, whatever the idle clocks.
  // The gating decision then starts from a flop and not from the commit path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero <= 1'b1;
    end else if (advance) begin
      zero <= ~|syndromes;
    end
  end

  // TILE VIEWS
  // Registered values only. The commits of this clock are added per bank in
  // the store bypass, after the tile and store selects.
  synd_t [TILES-1:0][ENGINE_LANES-1:0] syndrome_tiles;
  logic  [TILES-1:0][ENGINE_LANES-1:0] lookup_tiles;

  assign syndrome_tiles = syndromes;
  assign lookup_tiles   = lookup_flags;
  assign tile_syndromes = syndrome_tiles[read_index];
  assign tile_touched   = lookup_tiles[lookup_index];

endmodule
