// Syndrome store of the eight pairs, kept equal to the window by XOR updates.
module cfec_synd_store
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

           cfec_fill_if.sink                                      fill,
           cfec_issue_if.follower                                 issue,
           cfec_store_ctrl_if.store                               control,
           cfec_commit_if.store                                   commit,
    output synd_t                   [BANKS-1:0][ENGINE_LANES-1:0] read_syndromes
);

  localparam int PARTS = 2;
  localparam int GROUP_W = $clog2(WRITES_PER_BLOCK);

  typedef logic [SYND_W-1:0][N-1:0] row_masks_t;

  function automatic row_masks_t build_row_masks();
    row_masks_t masks;
    for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
      for (int column = 0; column < N; column++) begin
        masks[bit_index][column] = POSITION_SYNDROMES[N+column][bit_index];
      end
    end
    return masks;
  endfunction

  localparam row_masks_t ROW_MASKS = build_row_masks();

  synd_t [STORES-1:0][N-1:0] stores;

  // FILL CONTRIBUTIONS
  // Hard bits of a row land at positions N and up of its own entry, and each
  // bit lands at the position of its row in the entry of its column.
  logic [ROWS_PER_WRITE-1:0][N-1:0] hard_bits;
  row_t [ROWS_PER_WRITE-1:0] fill_rows;
  synd_t [ROWS_PER_WRITE-1:0] row_syndromes;
  synd_t [ROWS_PER_WRITE-1:0] offset_syndromes;
  synd_t [N-1:0] column_syndromes;
  logic [WRITES_PER_BLOCK-1:0] fill_write;

  always_comb begin
    for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
      for (int column = 0; column < N; column++) begin
        hard_bits[offset][column] = fill.rows[offset][column][SOFT_W-1];
      end
      fill_rows[offset] = row_t'(int'(fill.write_index) * ROWS_PER_WRITE + offset);
      offset_syndromes[offset] = POSITION_SYNDROMES[fill_rows[offset]];
      for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
        row_syndromes[offset][bit_index] = ^(hard_bits[offset] & ROW_MASKS[bit_index]);
      end
    end
  end

  for (genvar column = 0; column < N; column++) begin : g_column
    synd_t [ROWS_PER_WRITE-1:0] terms;

    for (genvar offset = 0; offset < ROWS_PER_WRITE; offset++) begin : g_offset
      assign terms[offset] = hard_bits[offset][column] ? offset_syndromes[offset] : '0;
    end

    always_comb begin
      for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
        logic [ROWS_PER_WRITE-1:0] bits;
        for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
          bits[offset] = terms[offset][bit_index];
        end
        column_syndromes[column][bit_index] = ^bits;
      end
    end
  end

  assign fill_write = WRITES_PER_BLOCK'(1) << fill.write_index[GROUP_W-1:0];

  // STORE DECODE
  logic [STORES-1:0][BANKS-1:0] own_select;
  logic [STORES-1:0][PARTS-1:0][BANKS-1:0][COMMIT_BUDGET-1:0] cross_select;
  logic [STORES-1:0][BANKS-1:0] bank_select;
  logic [STORES-1:0] accumulate;
  logic [STORES-1:0] lead;
  logic [STORES-1:0] clear;
  logic [STORES-1:0][1:0] read_clear;

  always_comb begin
    for (int store = 0; store < STORES; store++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        own_select[store][bank] = commit.own_store[bank] == store_t'(store);
        for (int part = 0; part < PARTS; part++) begin
          for (int index = 0; index < COMMIT_BUDGET; index++) begin
            cross_select[store][part][bank][index] =
                commit.cross_store[flip_port(bank, part, index)] == store_t'(store);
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
        bank_select[store][bank] = issue.bank_store[bank] == store_t'(store);
        store_read |= issue.advance && issue.bank_read[bank] && bank_select[store][bank];
      end
      accumulate[store] = fill.valid && control.accumulator_store == store_t'(store);
      lead[store] = fill.valid && control.leading_store == store_t'(store);
      clear[store] = control.clear && control.clear_store == store_t'(store);
      read_clear[store][0] = store_read && !issue.slot_index[3];
      read_clear[store][1] = store_read && issue.slot_index[3];
    end
  end

  // TILE DECODE
  logic [TILES-1:0] own_tile;
  logic [TILES-1:0] read_tile;

  assign own_tile  = TILES'(1) << commit.own_tile;
  assign read_tile = TILES'(1) << issue.tile;

  // STORES
  synd_t [STORES-1:0][ENGINE_LANES-1:0] tile_syndromes;
  logic  [STORES-1:0][ENGINE_LANES-1:0] tile_touched;

  for (genvar store = 0; store < STORES; store++) begin : g_store
    cfec_synd_store_slot u_slot (
        .clk              (clk),
        .rst_n            (rst_n),
        .advance          (issue.advance),
        .own_select       (own_select[store]),
        .bank_own_valid   (commit.own_valid),
        .bank_own_syndrome(commit.own_syndrome),
        .own_tile         (own_tile),
        .cross_select     (cross_select[store]),
        .cross_valid      (commit.cross_valid),
        .cross_entry      (commit.cross_entry),
        .cross_syndrome   (commit.cross_syndrome),
        .accumulate       (accumulate[store]),
        .lead             (lead[store]),
        .fill_write       (fill_write),
        .row_syndromes    (row_syndromes),
        .column_syndromes (column_syndromes),
        .clear            (clear[store]),
        .read_tile        (read_tile),
        .read_index       (issue.tile),
        .read_clear       (read_clear[store]),
        .lookup_index     (commit.lookup_tile),
        .lookup_parity    (commit.lookup_parity),
        .syndromes        (stores[store]),
        .zero             (control.zero[store]),
        .tile_syndromes   (tile_syndromes[store]),
        .tile_touched     (tile_touched[store])
    );
  end

  // BANK SELECTS
  // The tile and store selects take registered entries and flags, and the
  // commits of this clock are XORed or ORed in after them. This keeps the
  // select muxes off the path from the commit port.
  synd_t [BANKS-1:0][ENGINE_LANES-1:0] bank_syndromes;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    synd_t [ENGINE_LANES-1:0] read_updates;
    logic  [ENGINE_LANES-1:0] lookup_hits;

    cfec_synd_store_bypass u_bypass (
        .read_store    (issue.bank_store[bank]),
        .read_tile     (issue.tile),
        .lookup_store  (commit.lookup_store[bank]),
        .lookup_tile   (commit.lookup_tile),
        .own_valid     (commit.own_valid),
        .own_syndrome  (commit.own_syndrome),
        .own_store     (commit.own_store),
        .own_tile      (commit.own_tile),
        .cross_valid   (commit.cross_valid),
        .cross_store   (commit.cross_store),
        .cross_entry   (commit.cross_entry),
        .cross_syndrome(commit.cross_syndrome),
        .read_updates  (read_updates),
        .lookup_hits   (lookup_hits)
    );

    assign bank_syndromes[bank] = tile_syndromes[issue.bank_store[bank]] ^ read_updates;
    assign commit.lookup_touched[bank] = tile_touched[commit.lookup_store[bank]] | lookup_hits;
  end

  // READ REGISTERS
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (issue.advance && issue.bank_read[bank]) begin
        read_syndromes[bank] <= bank_syndromes[bank];
      end
    end
  end

endmodule
