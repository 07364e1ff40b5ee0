// Simulation model of the ASAP7 fake register file of 32 words by 46 bits.
module fakeregfile_32x46 (
    input             rclk,
    input             ren_in,
    input      [ 4:0] raddr_in,
    output reg [45:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in
);

  reg [45:0] memory[0:31];
  integer word;

  // Unknown write controls spoil the whole array
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < 32; word = word + 1) begin
        memory[word] <= {46{1'bx}};
      end
    end
  end

  // A read of the word being written returns unknown data
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && raddr_in == waddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
