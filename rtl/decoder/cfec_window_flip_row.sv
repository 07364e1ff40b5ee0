// Flip states of one row of a window slot.
module cfec_window_flip_row
  import cfec_pkg::*;
(
    input logic clk,

    input logic         clear,
    input logic [N-1:0] toggles,

    output logic [N-1:0] flips
);

  always_ff @(posedge clk) begin
    if (clear) begin
      flips <= '0;
    end else begin
      flips <= flips ^ toggles;
    end
  end

endmodule
