// Assertions bound into the syndrome store: reads against the entry updates.
module cfec_synd_store_checker
  import cfec_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            advance,
    input logic   [           BANKS-1:0]                   bank_read,
    input store_t [           BANKS-1:0]                   bank_store,
    input logic   [                 2:0]                   tile,
    input logic                                            clear,
    input store_t                                          clear_store,
    input logic   [          STORES-1:0]                   accumulate,
    input logic   [          STORES-1:0]                   lead,
    input logic   [WRITES_PER_BLOCK-1:0]                   fill_write,
    input synd_t  [  ROWS_PER_WRITE-1:0]                   row_syndromes,
    input synd_t  [               N-1:0]                   column_syndromes,
    input synd_t  [          STORES-1:0][           N-1:0] stores,
    input synd_t  [           BANKS-1:0][ENGINE_LANES-1:0] read_syndromes
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // READS OF THE LAST CLOCK
  // A read must equal its entry as written at the same edge, less the fill
  // contribution of that clock. A cleared store keeps nothing to compare.
  logic [BANKS-1:0] read_seen;
  store_t [BANKS-1:0] read_store;
  logic [2:0] read_tile;
  synd_t [BANKS-1:0][ENGINE_LANES-1:0] read_fill;

  function automatic synd_t fill_syndrome(input store_t store, input int entry);
    synd_t value;
    value = accumulate[store] ? column_syndromes[entry] : '0;
    if (lead[store] && fill_write[entry/ROWS_PER_WRITE]) begin
      value ^= row_syndromes[entry%ROWS_PER_WRITE];
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    read_tile <= tile;
    for (int bank = 0; bank < BANKS; bank++) begin
      read_seen[bank] <= rst_n && advance && bank_read[bank]
          && !(clear && clear_store == bank_store[bank]);
      read_store[bank] <= bank_store[bank];
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        read_fill[bank][lane] <= fill_syndrome(bank_store[bank], int'(tile) * ENGINE_LANES + lane);
      end
    end
  end

  // READ BYPASS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    synd_t [ENGINE_LANES-1:0] expected;

    always_comb begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        expected[lane] = stores[read_store[bank]][int'(read_tile)*ENGINE_LANES+lane]
            ^ read_fill[bank][lane];
      end
    end

    a_read_matches_entry :
    assert property (@(posedge clk) started && read_seen[bank] |-> read_syndromes[bank] == expected)
    else
      $error(
          "bank %0d read of store %0d tile %0d differs from its entries",
          bank,
          read_store[bank],
          read_tile
      );
  end

endmodule

bind cfec_synd_store cfec_synd_store_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .advance         (issue.advance),
    .bank_read       (issue.bank_read),
    .bank_store      (issue.bank_store),
    .tile            (issue.tile),
    .clear           (control.clear),
    .clear_store     (control.clear_store),
    .accumulate      (accumulate),
    .lead            (lead),
    .fill_write      (fill_write),
    .row_syndromes   (row_syndromes),
    .column_syndromes(column_syndromes),
    .stores          (stores),
    .read_syndromes  (read_syndromes)
);
