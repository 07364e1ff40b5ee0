// Assertions bound into every clock gate.
module cfec_clock_gate_checker (
    input logic clk,
    input logic enable,
    input logic test_enable,
    input logic gated_clk
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;
  logic expected_open;

  always @(posedge clk) begin
    started <= 1'b1;
    expected_open <= enable || test_enable;
  end

  a_enables_known :
  assert property (@(posedge clk) started |-> !$isunknown({enable, test_enable}))
  else $error("clock gate enable is unknown");

  // The high phase passes exactly when an enable was asserted at its rising edge
  a_high_phase :
  assert property (@(negedge clk) started |-> gated_clk == expected_open)
  else $error("gated clock high phase does not follow the enable at the rising edge");

endmodule

bind cfec_clock_gate cfec_clock_gate_checker u_checker (.*);
