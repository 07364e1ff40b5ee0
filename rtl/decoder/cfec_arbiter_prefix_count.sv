// Exclusive prefix sums over lanes, built as a Sklansky tree.
module cfec_arbiter_prefix_count #(
    parameter int COUNT = 16,
    parameter int SUM_W = 4
) (
    input  logic [COUNT-1:0][SUM_W-1:0] values,
    output logic [COUNT-1:0][SUM_W-1:0] below
);

  localparam int LEVELS = (COUNT > 1) ? $clog2(COUNT) : 1;

  logic [LEVELS:0][COUNT-1:0][SUM_W-1:0] sums;  // inclusive sums per level

  assign sums[0] = values;

  // Lanes in the upper half of each block add the last sum of the lower half
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar index = 0; index < COUNT; index++) begin : g_index
      localparam int HALF = 1 << level;
      localparam int SOURCE = (index / (2 * HALF)) * (2 * HALF) + HALF - 1;

      if ((index / HALF) % 2 == 1) begin : g_add
        assign sums[level+1][index] = sums[level][index] + sums[level][SOURCE];
      end else begin : g_pass
        assign sums[level+1][index] = sums[level][index];
      end
    end
  end

  assign below[0] = '0;
  for (genvar index = 1; index < COUNT; index++) begin : g_before
    assign below[index] = sums[LEVELS][index-1];
  end

endmodule
