// Logarithmic left shift of a row group's payload by whole steps.
module cfec_deframer_shifter #(
    parameter int IN_W     = 888,
    parameter int OUT_W    = 1912,
    parameter int STEP     = 8,     // bits per unit of the shift amount
    parameter int AMOUNT_W = 7
) (
    input  logic [    IN_W-1:0] data,
    input  logic [AMOUNT_W-1:0] amount,
    output logic [   OUT_W-1:0] shifted
);

  // Stage k moves the data by STEP * 2^k bits when bit k of the amount is set
  logic [AMOUNT_W:0][OUT_W-1:0] stages;

  assign stages[0] = OUT_W'(data);

  for (genvar stage = 0; stage < AMOUNT_W; stage++) begin : g_stage
    localparam int DISTANCE = STEP << stage;

    assign stages[stage+1] = amount[stage] ? {stages[stage][OUT_W-DISTANCE-1:0], DISTANCE'(0)}
        : stages[stage];
  end

  assign shifted = stages[AMOUNT_W];

endmodule
