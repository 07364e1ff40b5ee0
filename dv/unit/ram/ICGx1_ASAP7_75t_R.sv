// Behavioural model of the ASAP7 integrated clock gate for macro-view tests.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic open;

  always_latch begin
    if (!CLK) open = ENA || SE;
  end

  assign GCLK = CLK && open;

endmodule
