// Behaviour shared by the simulation models of the ASAP7 fake one-port RAMs.
module fakeram7_model #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDRESS_W = 6
) (
    input                      clk,
    input                      ce_in,
    input                      we_in,
    input      [ADDRESS_W-1:0] addr_in,
    input      [    WIDTH-1:0] wd_in,
    output reg [    WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  integer word;

  // Read data holds while ce_in is low and is unknown after a write. Unknown
  // controls spoil the read data, and the whole array when a write may happen.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      memory[addr_in] <= wd_in;
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in !== 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          memory[word] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
