// Routing between the physical slots and the bank roles of the window.
module cfec_window_xbar
  import cfec_pkg::*;
(
    input logic rst_n,

    cfec_flip_if.window flips,

    output logic [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_valid,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_row,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_column,
    output logic [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_valid,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_row,
    output row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_column,

    input  logic [BANKS-1:0][       SLOTS-1:0]        newer_select,       // one-hot per bank
    input  logic [BANKS-1:0][       SLOTS-1:0]        older_select,       // one-hot per bank
    input  logic [SLOTS-1:0][ENGINE_LANES-1:0][N-1:0] slot_row_marks,
    input  logic [SLOTS-1:0][ENGINE_LANES-1:0][N-1:0] slot_column_marks,
    output logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_row_marks,
    output logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_column_marks,

    input  logic [         SLOTS-1:0][ROWS_PER_WRITE-1:0][N-1:0] slot_drain_flips,
    output logic [ROWS_PER_WRITE-1:0][             N-1:0]        drain_flips
);

  localparam int LOOKUP_BITS = ENGINE_LANES * N;
  localparam int DRAIN_BITS = ROWS_PER_WRITE * N;

  // PORT DECODE
  // Each flip port is decoded once into a slot one-hot, held per slot over the
  // ports.
  logic [FLIP_PORTS-1:0] flip_valid;
  logic [SLOTS-1:0][FLIP_PORTS-1:0] port_slots;

  assign flip_valid = rst_n ? flips.valid : '0;

  for (genvar port = 0; port < FLIP_PORTS; port++) begin : g_port
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_port_slot
      assign port_slots[slot][port] = flip_valid[port] && flips.slot[port] == slot_t'(slot);
    end
  end

  // FLIPS BY SLOT
  // A slot is the newer block of at most one bank and the older block of at
  // most one bank, so each of its flip inputs merges one port per bank.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar index = 0; index < COMMIT_BUDGET; index++) begin : g_index
      logic [BANKS-1:0] row_hits;
      logic [BANKS-1:0] column_hits;
      row_t [BANKS-1:0][1:0] row_entries;
      row_t [BANKS-1:0][1:0] column_entries;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
        localparam int ROW_PORT = flip_port(bank, FLIP_ROW_PART, index);
        localparam int COLUMN_PORT = flip_port(bank, FLIP_COLUMN_PART, index);

        assign row_hits[bank] = port_slots[slot][ROW_PORT];
        assign column_hits[bank] = port_slots[slot][COLUMN_PORT];
        assign row_entries[bank] = {flips.row[ROW_PORT], flips.column[ROW_PORT]};
        assign column_entries[bank] = {flips.row[COLUMN_PORT], flips.column[COLUMN_PORT]};
      end

      assign row_flip_valid[slot][index] = |row_hits;
      assign column_flip_valid[slot][index] = |column_hits;

      cfec_window_select #(
          .WIDTH(2 * ROW_W),
          .TERMS(BANKS)
      ) u_row (
          .select(row_hits),
          .terms (row_entries),
          .result({row_flip_row[slot][index], row_flip_column[slot][index]})
      );

      cfec_window_select #(
          .WIDTH(2 * ROW_W),
          .TERMS(BANKS)
      ) u_column (
          .select(column_hits),
          .terms (column_entries),
          .result({column_flip_row[slot][index], column_flip_column[slot][index]})
      );
    end
  end

  // LOOKUPS BY BANK
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_lookup_bank
    cfec_window_select #(
        .WIDTH(LOOKUP_BITS),
        .TERMS(SLOTS)
    ) u_row_lookup (
        .select(newer_select[bank]),
        .terms (slot_row_marks),
        .result(bank_row_marks[bank])
    );

    cfec_window_select #(
        .WIDTH(LOOKUP_BITS),
        .TERMS(SLOTS)
    ) u_column_lookup (
        .select(older_select[bank]),
        .terms (slot_column_marks),
        .result(bank_column_marks[bank])
    );
  end

  // DRAIN
  // Only the draining slot has a drain group selected, so the slots are ORed.
  cfec_window_select #(
      .WIDTH(DRAIN_BITS),
      .TERMS(SLOTS)
  ) u_drain (
      .select('1),
      .terms (slot_drain_flips),
      .result(drain_flips)
  );

endmodule
