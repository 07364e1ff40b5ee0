// Lanes of each bank whose entries the updates of the source lanes hit.
module cfec_arbiter_stale_lanes
  import cfec_pkg::*;
#(
    localparam int MATRIX_W = ENGINE_LANES * ENGINE_LANES
) (
    input  logic [BANKS-1:0][ENGINE_LANES-1:0] row_sources,
    input  logic [BANKS-1:0][ENGINE_LANES-1:0] column_sources,
    input  logic [BANKS-1:0][    MATRIX_W-1:0] row_hits,        // [bank][source lane][lane]
    input  logic [BANKS-1:0][    MATRIX_W-1:0] column_hits,
    output logic [BANKS-1:0][ENGINE_LANES-1:0] stale
);

  typedef logic [ENGINE_LANES-1:0][ENGINE_LANES-1:0] bank_matrix_t;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_matrix_t row_lanes;
      bank_matrix_t column_lanes;
      row_lanes = row_hits[bank];
      column_lanes = column_hits[bank];
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        stale[bank][lane] = 1'b0;
        for (int source = 0; source < ENGINE_LANES; source++) begin
          stale[bank][lane] |= row_sources[bank][source] && row_lanes[source][lane]
              || column_sources[bank][source] && column_lanes[source][lane];
        end
      end
    end
  end

endmodule
