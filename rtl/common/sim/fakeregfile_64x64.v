// Simulation model of the ASAP7 fake register file of 64 words by 64 bits.
module fakeregfile_64x64 (
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] memory[0:63];
  integer word;

  // Unknown write controls spoil the whole array
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < 64; word = word + 1) begin
        memory[word] <= {64{1'bx}};
      end
    end
  end

  // A read of the word being written returns unknown data
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && raddr_in == waddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
