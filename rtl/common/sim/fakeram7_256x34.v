// Simulation model of the ASAP7 fake one-port RAM of 256 words by 34 bits.
module fakeram7_256x34 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 7:0] addr_in,
    input      [33:0] wd_in,
    output reg [33:0] rd_out
);

  reg [33:0] memory[0:255];
  integer word;

  // Read data holds while ce_in is low and is unknown after a write. Unknown
  // controls spoil the read data, and the whole array when a write may happen.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      memory[addr_in] <= wd_in;
      rd_out <= {34{1'bx}};
    end else if (ce_in !== 1'b0) begin
      rd_out <= {34{1'bx}};
      if (we_in !== 1'b0) begin
        for (word = 0; word < 256; word = word + 1) begin
          memory[word] <= {34{1'bx}};
        end
      end
    end
  end

endmodule
