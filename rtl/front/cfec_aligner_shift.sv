// Logarithmic shifter that moves a window of elements down by a multiple of a step.
module cfec_aligner_shift #(
    parameter int ELEMENT_W = 1,
    parameter int INPUTS    = 2,
    parameter int OUTPUTS   = 1,
    parameter int STEP      = 1,  // elements per unit of shift
    parameter int SHIFT_W   = 1
) (
    input  logic [ INPUTS-1:0][ELEMENT_W-1:0] in,
    input  logic [SHIFT_W-1:0]                shift,
    output logic [OUTPUTS-1:0][ELEMENT_W-1:0] out     // out[i] = in[i + STEP * shift]
);

  if (OUTPUTS + STEP * ((1 << SHIFT_W) - 1) > INPUTS) begin : g_bad_range
    $error(
        "cfec_aligner_shift: %0d inputs cannot feed every shift of %0d outputs", INPUTS, OUTPUTS
    );
  end

  // STAGES
  logic [SHIFT_W:0][INPUTS-1:0][ELEMENT_W-1:0] stage;

  assign stage[0] = in;

  for (genvar level = 0; level < SHIFT_W; level++) begin : g_level
    localparam int DISTANCE = STEP << level;

    for (genvar index = 0; index < INPUTS; index++) begin : g_element
      if (index + DISTANCE < INPUTS) begin : g_inside
        assign stage[level+1][index] = shift[level] ? stage[level][index+DISTANCE]
            : stage[level][index];
      end else begin : g_outside
        assign stage[level+1][index] = shift[level] ? '0 : stage[level][index];
      end
    end
  end

  assign out = stage[SHIFT_W][OUTPUTS-1:0];

endmodule
