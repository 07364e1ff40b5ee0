// AND-OR select of several terms, reduced as a balanced tree.
module cfec_window_select #(
    parameter int WIDTH = 1,
    parameter int TERMS = 2
) (
    input  logic [TERMS-1:0]            select,
    input  logic [TERMS-1:0][WIDTH-1:0] terms,
    output logic [WIDTH-1:0]            result
);

  // Node n has children 2n+1 and 2n+2, and the terms are the last TERMS nodes
  localparam int NODES = 2 * TERMS - 1;
  localparam int FIRST_LEAF = TERMS - 1;

  logic [NODES-1:0][WIDTH-1:0] nodes;

  for (genvar node = 0; node < NODES; node++) begin : g_node
    if (node >= FIRST_LEAF) begin : g_leaf
      assign nodes[node] = {WIDTH{select[node-FIRST_LEAF]}} & terms[node-FIRST_LEAF];
    end else begin : g_inner
      assign nodes[node] = nodes[2*node+1] | nodes[2*node+2];
    end
  end

  assign result = nodes[0];

endmodule
