// Behavioural ASAP7 flip-flops, latches and clock gate for Verilator runs of netlists.

// The platform's sequential models are UDP tables, which Verilator does not
// take, so these cells replace that one file in Verilator builds. The other
// cell files are used as they are. Icarus runs keep the platform's own
// models, whose flops start at X.

// RISING-EDGE FLOPS
module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// FALLING-EDGE FLOPS
module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(negedge CLK) Q <= D;
endmodule

// LATCHES
module DHLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always_latch if (CLK) Q = D;
endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always_latch if (!CLK) Q = D;
endmodule

// CLOCK GATE
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg open;

  always_latch if (!CLK) open = ENA | SE;

  assign GCLK = CLK & open;
endmodule
