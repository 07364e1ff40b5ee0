// Glitch-free clock gate with a test override.
module cfec_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  // Transparent while clk is low, so a change of enable in the high phase
  // cannot cut the pulse short
  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_enable;
    end
  end

  assign gated_clk = clk && enable_latched;
`endif

endmodule
