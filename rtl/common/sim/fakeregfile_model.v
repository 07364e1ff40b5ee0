// Behaviour shared by the simulation models of the ASAP7 fake register files.
module fakeregfile_model #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDRESS_W = 6
) (
    input                      rclk,
    input                      ren_in,
    input      [ADDRESS_W-1:0] raddr_in,
    output reg [    WIDTH-1:0] rdata_out,
    input                      wclk,
    input                      wen_in,
    input      [ADDRESS_W-1:0] waddr_in,
    input      [    WIDTH-1:0] wdata_in,
    input      [    WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  integer word;

  // Unknown write controls spoil the whole array
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        memory[word] <= {WIDTH{1'bx}};
      end
    end
  end

  // A read of the word being written returns unknown data
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && raddr_in == waddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
