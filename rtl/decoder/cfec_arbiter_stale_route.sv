// Banks that a source bank's updates make stale, from one read to a later one.
module cfec_arbiter_stale_route
  import cfec_pkg::*;
#(
    parameter int WIDTH = ENGINE_LANES
) (
    input  logic                        after_shift,     // a shift lies between the two reads
    input  logic [BANKS-1:0][WIDTH-1:0] row_updates,     // per source bank
    input  logic [BANKS-1:1][WIDTH-1:0] column_updates,
    output logic [BANKS-1:0][WIDTH-1:0] row_stale,       // per bank of the later read
    output logic [BANKS-1:0][WIDTH-1:0] column_stale
);

  // A row part of bank b updates pair b+1 and a column part pair b-1. Across a
  // shift every pair has moved down one bank, and bank 4's row part reaches
  // the leading store, which has become pair 4.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    if (bank == 0) begin : g_row_first
      assign row_stale[bank] = after_shift ? row_updates[bank] : '0;
    end else begin : g_row
      assign row_stale[bank] = after_shift ? row_updates[bank] : row_updates[bank-1];
    end

    if (bank + 2 < BANKS) begin : g_column
      assign column_stale[bank] = after_shift ? column_updates[bank+2] : column_updates[bank+1];
    end else if (bank + 1 < BANKS) begin : g_column_next
      assign column_stale[bank] = after_shift ? '0 : column_updates[bank+1];
    end else begin : g_column_last
      assign column_stale[bank] = '0;
    end
  end

endmodule
