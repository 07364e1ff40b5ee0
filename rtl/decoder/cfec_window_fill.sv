// Fill stage of the window, hard decisions and reliability marks of a row write.
module cfec_window_fill
  import cfec_pkg::*;
#(
    localparam int GROUP_W = $clog2(WRITES_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,

    input logic                              valid,
    input soft_t [ROWS_PER_WRITE-1:0][N-1:0] rows,
    input logic  [       GROUP_W-1:0]        write_group,
    input logic  [               1:0]        rel_threshold,
    input slot_t                             slot,

    output logic                              fill_write,
    output slot_t                             fill_slot,
    output logic  [       GROUP_W-1:0]        fill_group,
    output logic  [    WRITE_BITS-1:0]        fill_hard,
    output logic  [ROWS_PER_WRITE-1:0][N-1:0] fill_marks,
    output logic  [         SLOTS-1:0]        slot_write
);

  // HARD DECISIONS AND MARKS
  logic [ROWS_PER_WRITE-1:0][N-1:0] fill_marks_next;
  logic [    WRITE_BITS-1:0]        fill_hard_next;

  always_comb begin
    for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
      for (int column = 0; column < N; column++) begin
        fill_hard_next[offset*N+column] = rows[offset][column][SOFT_W-1];
        fill_marks_next[offset][column] = rel_threshold != '0
            && rows[offset][column][MAG_W-1:0] >= rel_threshold;
      end
    end
  end

  // STAGE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_write <= 1'b0;
    end else begin
      fill_write <= valid;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      fill_slot  <= slot;
      fill_group <= write_group;
      fill_hard  <= fill_hard_next;
      fill_marks <= fill_marks_next;
    end
  end

  // SLOT WRITES
  for (genvar index = 0; index < SLOTS; index++) begin : g_slot
    assign slot_write[index] = fill_write && fill_slot == slot_t'(index);
  end

endmodule
