// Flip states of one row of a window slot.
module cfec_window_flip_row
  import cfec_pkg::*;
(
    input logic clk,

    input logic clear,

    input logic [           N-1:0] row_toggles,     // row-part flips of this row's lane
    input logic                    row_tile,        // flip tile holds this row
    input logic [ENGINE_LANES-1:0] column_toggles,  // column-part flips of this row
    input logic [           N-1:0] tile_columns,    // columns of the flip tile

    output logic [N-1:0] flips
);

  logic [N-1:0] toggles;

  assign toggles = ({N{row_tile}} & row_toggles) | ({TILES{column_toggles}} & tile_columns);

  always_ff @(posedge clk) begin
    if (clear) begin
      flips <= '0;
    end else begin
      flips <= flips ^ toggles;
    end
  end

endmodule
