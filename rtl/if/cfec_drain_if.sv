// Rows of the leaving block, hard decision XOR flip state, to the deframer.
interface cfec_drain_if;
  import cfec_pkg::*;

  logic valid;
  logic [3:0] row_group;  // rows row_group*ROWS_PER_WRITE and on
  logic [ROWS_PER_WRITE-1:0][N-1:0] bits;  // corrected bits
  logic [ROWS_PER_WRITE-1:0][N-1:0] flips;  // positions the decoder flipped

  modport source(output valid, row_group, bits, flips);
  modport sink(input valid, row_group, bits, flips);
endinterface
