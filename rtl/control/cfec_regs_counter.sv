// Saturating 48-bit event counter with a snapshot for reads.
module cfec_regs_counter #(
    parameter  int INCREMENT_W = 1,
    localparam int COUNT_W     = 48
) (
    input  logic                   clk,
    input  logic                   presetn,
    input  logic [INCREMENT_W-1:0] increment,
    input  logic                   snapshot,
    input  logic                   clear,          // with snapshot, the new period starts now
    output logic [    COUNT_W-1:0] snapshot_value
);

  logic [COUNT_W-1:0] count;
  logic [  COUNT_W:0] sum;

  assign sum = {1'b0, count} + (COUNT_W + 1)'(increment);

  // An increment in the clock of a clear belongs to the new period
  always_ff @(posedge clk) begin
    if (!presetn) begin
      count <= '0;
    end else if (snapshot && clear) begin
      count <= COUNT_W'(increment);
    end else if (sum[COUNT_W]) begin
      count <= '1;
    end else begin
      count <= sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      snapshot_value <= '0;
    end else if (snapshot) begin
      snapshot_value <= count;
    end
  end

endmodule
