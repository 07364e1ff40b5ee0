// Reliability marks of the rows and columns a bank is decoding.
// Marks for a decode read at slot t are presented during slot t+7.
interface cfec_rel_if;
  import cfec_pkg::*;

  // row_marks[b][e][c]: mark of W(b+1)[r][c], col_marks[b][e][p]: mark of W(b)[p][r]
  // with r the entry of lane e
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] row_marks;
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] col_marks;

  modport window(output row_marks, col_marks);
  modport bank(input row_marks, col_marks);
endinterface
