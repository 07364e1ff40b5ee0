// Row writes from the interleaver into the window and syndrome store.
interface cfec_fill_if;
  import cfec_pkg::*;

  logic valid;
  soft_t [ROWS_PER_WRITE-1:0][N-1:0] rows;  // rows[i][c]: row write_index*ROWS_PER_WRITE+i, column c
  logic [3:0] write_index;  // 0 to 15 within the block
  logic block_start;  // write_index is 0
  logic frame_start;  // first write of a frame
  logic erased;  // any bit of this write is erased or substituted
  logic discontinuity;  // first write of a frame after a resynchronization
  logic frame_missed;  // first write of a missed frame
  logic three_core;  // the write belongs to a three-core frame
  logic [1:0] rel_threshold;  // REL_THR of the frame the write belongs to
  logic flush;  // no write: the read side resynchronizes after the frame just written

  modport source(
      output valid, rows, write_index, block_start, frame_start, erased, discontinuity, frame_missed,
      three_core, rel_threshold, flush
  );
  modport sink(
      input valid, rows, write_index, block_start, frame_start, erased, discontinuity, frame_missed,
      three_core, rel_threshold, flush
  );
endinterface
