// Row and column syndrome contributions of a row write to the syndrome store.
module cfec_synd_store_fill
  import cfec_pkg::*;
(
    input soft_t [ROWS_PER_WRITE-1:0][N-1:0] rows,
    input logic  [               3:0]        write_index,

    output logic  [WRITES_PER_BLOCK-1:0] fill_write,       // one-hot row group
    output synd_t [  ROWS_PER_WRITE-1:0] row_syndromes,
    output synd_t [               N-1:0] column_syndromes
);

  localparam int GROUP_W = $clog2(WRITES_PER_BLOCK);

  typedef logic [SYND_W-1:0][N-1:0] row_masks_t;

  function automatic row_masks_t build_row_masks();
    row_masks_t masks;
    for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
      for (int column = 0; column < N; column++) begin
        masks[bit_index][column] = POSITION_SYNDROMES[N+column][bit_index];
      end
    end
    return masks;
  endfunction

  localparam row_masks_t ROW_MASKS = build_row_masks();

  // FILL CONTRIBUTIONS
  // Hard bits of a row land at positions N and up of its own entry, and each
  // bit lands at the position of its row in the entry of its column.
  logic [ROWS_PER_WRITE-1:0][N-1:0] hard_bits;
  row_t [ROWS_PER_WRITE-1:0] fill_rows;
  synd_t [ROWS_PER_WRITE-1:0] offset_syndromes;

  always_comb begin
    for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
      for (int column = 0; column < N; column++) begin
        hard_bits[offset][column] = rows[offset][column][SOFT_W-1];
      end
      fill_rows[offset] = row_t'(int'(write_index) * ROWS_PER_WRITE + offset);
      offset_syndromes[offset] = POSITION_SYNDROMES[fill_rows[offset]];
      for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
        row_syndromes[offset][bit_index] = ^(hard_bits[offset] & ROW_MASKS[bit_index]);
      end
    end
  end

  for (genvar column = 0; column < N; column++) begin : g_column
    synd_t [ROWS_PER_WRITE-1:0] terms;

    for (genvar offset = 0; offset < ROWS_PER_WRITE; offset++) begin : g_offset
      assign terms[offset] = hard_bits[offset][column] ? offset_syndromes[offset] : '0;
    end

    always_comb begin
      for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
        logic [ROWS_PER_WRITE-1:0] bits;
        for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
          bits[offset] = terms[offset][bit_index];
        end
        column_syndromes[column][bit_index] = ^bits;
      end
    end
  end

  assign fill_write = WRITES_PER_BLOCK'(1) << write_index[GROUP_W-1:0];

endmodule
