// One-hot select of a row segment among the write patterns of the interleaver.
module cfec_interleaver_select #(
    parameter int TERMS = 2,
    parameter int WIDTH = 1
) (
    input  logic [TERMS-1:0][WIDTH-1:0] terms,
    input  logic [TERMS-1:0]            select,  // one-hot or zero
    output logic [WIDTH-1:0]            out
);

  localparam int LEVELS = $clog2(TERMS);
  localparam int LEAVES = 1 << LEVELS;

  // MASKED TERMS
  logic [LEVELS:0][LEAVES-1:0][WIDTH-1:0] node;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < TERMS) begin : g_term
      assign node[0][leaf] = select[leaf] ? terms[leaf] : '0;
    end else begin : g_pad
      assign node[0][leaf] = '0;
    end
  end

  // OR TREE
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> (level + 1);

    for (genvar index = 0; index < NODES; index++) begin : g_node
      assign node[level+1][index] = node[level][2*index] | node[level][2*index+1];
    end

    for (genvar index = NODES; index < LEAVES; index++) begin : g_unused
      assign node[level+1][index] = '0;
    end
  end

  assign out = node[LEVELS][0];

endmodule
