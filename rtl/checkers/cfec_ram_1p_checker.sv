// Assertions bound into every one-port RAM wrapper.
module cfec_ram_1p_checker #(
    parameter  int DEPTH         = 64,
    localparam int ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input logic                     clk,
    input logic                     enable,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] address
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // CONTROLS
  a_enable_known :
  assert property (@(posedge clk) started |-> !$isunknown(enable))
  else $error("RAM enable is unknown");

  a_access_known :
  assert property (@(posedge clk) started && enable |-> !$isunknown({write_enable, address}))
  else $error("RAM access with an unknown write enable or address");

  a_address_in_range :
  assert property (@(posedge clk) started && enable |-> int'(address) < DEPTH)
  else $error("RAM address %0d is outside %0d words", address, DEPTH);

endmodule

bind cfec_ram_1p cfec_ram_1p_checker #(.DEPTH(DEPTH)) u_checker (.*);
