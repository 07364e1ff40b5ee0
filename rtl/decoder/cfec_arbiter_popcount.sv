// Number of set bits, added in a balanced tree.
module cfec_arbiter_popcount #(
    parameter  int COUNT = 16,
    localparam int SUM_W = $clog2(COUNT + 1)
) (
    input  logic [COUNT-1:0] bits,
    output logic [SUM_W-1:0] total
);

  localparam int LEVELS = $clog2(COUNT);
  localparam int LEAVES = 1 << LEVELS;

  logic [LEVELS:0][LEAVES-1:0][SUM_W-1:0] sums;

  for (genvar index = 0; index < LEAVES; index++) begin : g_leaf
    if (index < COUNT) begin : g_bit
      assign sums[0][index] = SUM_W'(bits[index]);
    end else begin : g_pad
      assign sums[0][index] = '0;
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar index = 0; index < LEAVES; index++) begin : g_node
      if (index < (LEAVES >> (level + 1))) begin : g_add
        assign sums[level+1][index] = sums[level][2*index] + sums[level][2*index+1];
      end else begin : g_unused
        assign sums[level+1][index] = '0;
      end
    end
  end

  assign total = sums[LEVELS][0];

endmodule
