// Simulation model of the ASAP7 fake one-port RAM of 2048 words by 39 bits.
module fakeram7_2048x39 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);

  reg [38:0] memory[0:2047];
  integer word;

  // Read data holds while ce_in is low and is unknown after a write. Unknown
  // controls spoil the read data, and the whole array when a write may happen.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      memory[addr_in] <= wd_in;
      rd_out <= {39{1'bx}};
    end else if (ce_in !== 1'b0) begin
      rd_out <= {39{1'bx}};
      if (we_in !== 1'b0) begin
        for (word = 0; word < 2048; word = word + 1) begin
          memory[word] <= {39{1'bx}};
        end
      end
    end
  end

endmodule
