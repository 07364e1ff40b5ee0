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

  synd_t [          STORES-1:0][N-1:0] stores;

  // FILL CONTRIBUTIONS
  logic  [WRITES_PER_BLOCK-1:0]        fill_write;
  synd_t [  ROWS_PER_WRITE-1:0]        row_syndromes;
  synd_t [               N-1:0]        column_syndromes;

  cfec_synd_store_fill u_fill (
      .rows            (fill.rows),
      .write_index     (fill.write_index),
      .fill_write      (fill_write),
      .row_syndromes   (row_syndromes),
      .column_syndromes(column_syndromes)
  );

  // STORE AND TILE DECODE
  logic [STORES-1:0][BANKS-1:0] own_select;
  logic [STORES-1:0][PARTS-1:0][BANKS-1:0][COMMIT_BUDGET-1:0] cross_select;
  logic [STORES-1:0] accumulate;
  logic [STORES-1:0] lead;
  logic [STORES-1:0] clear;
  logic [STORES-1:0][1:0] read_clear;
  logic [TILES-1:0] own_tile;
  logic [TILES-1:0] read_tile;

  cfec_synd_store_decode u_decode (
      .fill_valid       (fill.valid),
      .accumulator_store(control.accumulator_store),
      .leading_store    (control.leading_store),
      .clear            (control.clear),
      .clear_store      (control.clear_store),
      .advance          (issue.advance),
      .slot_parity      (issue.slot_index[3]),
      .tile             (issue.tile),
      .bank_read        (issue.bank_read),
      .bank_store       (issue.bank_store),
      .own_store        (commit.own_store),
      .own_tile         (commit.own_tile),
      .cross_store      (commit.cross_store),
      .own_select       (own_select),
      .cross_select     (cross_select),
      .accumulate       (accumulate),
      .lead             (lead),
      .store_clear      (clear),
      .read_clear       (read_clear),
      .own_tile_select  (own_tile),
      .read_tile        (read_tile)
  );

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

  // BYPASSES
  synd_t [BANKS-1:0][ENGINE_LANES-1:0] read_updates;
  logic  [BANKS-1:0][ENGINE_LANES-1:0] lookup_hits;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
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
        .read_updates  (read_updates[bank]),
        .lookup_hits   (lookup_hits[bank])
    );
  end

  // READS
  cfec_synd_store_read u_read (
      .clk           (clk),
      .advance       (issue.advance),
      .bank_read     (issue.bank_read),
      .bank_store    (issue.bank_store),
      .lookup_store  (commit.lookup_store),
      .tile_syndromes(tile_syndromes),
      .tile_touched  (tile_touched),
      .read_updates  (read_updates),
      .lookup_hits   (lookup_hits),
      .read_syndromes(read_syndromes),
      .lookup_touched(commit.lookup_touched)
  );

endmodule
