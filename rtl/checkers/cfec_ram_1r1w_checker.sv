// Assertions bound into every one-read one-write RAM wrapper.
module cfec_ram_1r1w_checker #(
    parameter  int DEPTH         = 64,
    localparam int ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input logic                     clk,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // READ PORT
  a_read_enable_known :
  assert property (@(posedge clk) started |-> !$isunknown(read_enable))
  else $error("RAM read enable is unknown");

  a_read_address_known :
  assert property (@(posedge clk) started && read_enable |-> !$isunknown(read_address))
  else $error("RAM read with an unknown address");

  a_read_address_in_range :
  assert property (@(posedge clk) started && read_enable |-> int'(read_address) < DEPTH)
  else $error("RAM read address %0d is outside %0d words", read_address, DEPTH);

  // WRITE PORT
  a_write_enable_known :
  assert property (@(posedge clk) started |-> !$isunknown(write_enable))
  else $error("RAM write enable is unknown");

  a_write_address_known :
  assert property (@(posedge clk) started && write_enable |-> !$isunknown(write_address))
  else $error("RAM write with an unknown address");

  a_write_address_in_range :
  assert property (@(posedge clk) started && write_enable |-> int'(write_address) < DEPTH)
  else $error("RAM write address %0d is outside %0d words", write_address, DEPTH);

endmodule

bind cfec_ram_1r1w cfec_ram_1r1w_checker #(.DEPTH(DEPTH)) u_checker (.*);
