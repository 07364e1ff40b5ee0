// Routing between the physical slots and the bank roles of the window.
module cfec_window_xbar
  import cfec_pkg::*;
(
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
