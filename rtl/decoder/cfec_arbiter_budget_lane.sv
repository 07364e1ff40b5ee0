// One lane of the flip budget scan: admit the decode if both parts still fit.
module cfec_arbiter_budget_lane
  import cfec_pkg::*;
#(
    localparam int COUNT_W = $clog2(COMMIT_BUDGET + 1)
) (
    input  logic               eligible,
    input  logic [COUNT_W-1:0] row_need,
    input  logic [COUNT_W-1:0] column_need,
    input  logic [COUNT_W-1:0] row_used,
    input  logic [COUNT_W-1:0] column_used,
    output logic               fits,
    output logic [COUNT_W-1:0] row_next,
    output logic [COUNT_W-1:0] column_next
);

  logic [COUNT_W:0] row_total;
  logic [COUNT_W:0] column_total;

  assign row_total = (COUNT_W + 1)'(row_used) + (COUNT_W + 1)'(row_need);
  assign column_total = (COUNT_W + 1)'(column_used) + (COUNT_W + 1)'(column_need);

  assign fits = eligible && row_total <= (COUNT_W + 1)'(COMMIT_BUDGET)
      && column_total <= (COUNT_W + 1)'(COMMIT_BUDGET);

  assign row_next = fits ? row_total[COUNT_W-1:0] : row_used;
  assign column_next = fits ? column_total[COUNT_W-1:0] : column_used;

endmodule
