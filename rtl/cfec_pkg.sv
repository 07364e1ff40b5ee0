// Sizes, field constants and shared types of Cuamba-FEC.
package cfec_pkg;

  // SIZES
`ifdef CFEC_N
  localparam int N = `CFEC_N;
`else
  localparam int N = 128;
`endif

  localparam int M = $clog2(2 * N);  // field degree, 2N = 2^M
  localparam int CW_LEN = 2 * N;  // extended codeword length
  localparam int PARITY_BITS = 2 * M + 1;  // BCH parity plus overall parity
  localparam int PAYLOAD_BITS = N - PARITY_BITS;  // payload bits per block row
  localparam int SYND_W = 2 * M + 1;  // {P, S3, S1}
  localparam int POS_W = M + 1;  // codeword position 0 .. 2N-1
  localparam int ROW_W = $clog2(N);

  localparam int CORES = 4;
  localparam int POLS = 2;
  localparam int TRIBS = CORES * POLS;
  localparam int CORE_BITS = N * N / 64;  // coded bits per core per clock
  localparam int TRIB_BITS = CORE_BITS / POLS;  // coded bits per tributary per clock
  localparam int LANES = N * N / 128;  // complex samples per core per clock
  localparam int LANES_PER_POL = LANES / 2;
  localparam int SAMPLE_W = 8;
  localparam int ROWS_PER_WRITE = (N >= 16) ? N / 16 : 1;  // one row per write in the proof build
  localparam int WRITE_BITS = ROWS_PER_WRITE * N;  // bits per row write
  localparam int SEGMENTS = 8;  // segments per row
  localparam int SEG_BITS = N / SEGMENTS;
  localparam int WRITES_PER_BLOCK = N / ROWS_PER_WRITE;
  // A three-core row can give one core four of its eight segments
  localparam int BLOCK_COUNT_W = $clog2(N * N / 2 + 1);  // corrections of one block per core

  // Overhead word of 256 bits per core, one clock at full size
  localparam int OH_BITS = 256;
  localparam int OH_CLOCKS = (OH_BITS + CORE_BITS - 1) / CORE_BITS;
  localparam int BLOCKS_PER_FRAME = 6;
  localparam int DATA_CLOCKS_4 = BLOCKS_PER_FRAME * N * N / (4 * CORE_BITS);  // 96
  localparam int DATA_CLOCKS_3 = BLOCKS_PER_FRAME * N * N / (3 * CORE_BITS);  // 128
  localparam int FRAME_PAYLOAD_BITS = BLOCKS_PER_FRAME * N * PAYLOAD_BITS;

  // Soft bit: {hard, magnitude}
  localparam int MAG_W = 2;
  localparam int SOFT_W = 1 + MAG_W;

  // Quantizer thresholds on the sample amplitude, saturated at the top
  localparam int THRESHOLD_W = 8;
  localparam int THRESHOLDS = 3;
  localparam int SILENT_EDGE = 8;  // |y| below it on every symbol lane erases the word
  localparam int COMBINER_DEPTH = 2;  // sample port to soft-bit interface, in clocks
  localparam int ALIGNER_DEPTH = 5;  // soft-bit interface to lane output, in clocks

  // Window and decoder
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int STORES = 8;
  localparam int BANKS = 5;
  localparam int TILES = 8;  // issue clocks per iteration
  localparam int ENGINE_LANES = N / TILES;  // lanes per bank
  localparam int ENGINES = BANKS * ENGINE_LANES;
  localparam int ISSUE_SLOTS = 2 * TILES;  // slots per interval
  localparam int DECODE_DEPTH = 11;  // read-to-commit depth in slots
  localparam int RETIRE_SLOT = DECODE_DEPTH + 2;  // retiring store checked and cleared
  localparam int COMMIT_BUDGET = 8;  // row-part and column-part flips per bank per slot

  // Flip port order: flip j of bank b is on port (2b + part) * COMMIT_BUDGET + j,
  // with the row-part flips (bits of W(b+1)) before the column-part flips (bits of W(b)).
  localparam int FLIP_ROW_PART = 0;
  localparam int FLIP_COLUMN_PART = 1;
  localparam int FLIP_PORTS = BANKS * 2 * COMMIT_BUDGET;

  function automatic int flip_port(input int bank, input int part, input int index);
    return (2 * bank + part) * COMMIT_BUDGET + index;
  endfunction

  // Output stream
  localparam int TDATA_W = N * N / 16;
  localparam int TKEEP_W = (TDATA_W >= 8) ? TDATA_W / 8 : 1;
  localparam int TUSER_W = 2;
  localparam int TUSER_FLAGGED = 0;
  localparam int TUSER_TRUNCATED = 1;
  localparam int OUT_FIFO_DEPTH = 128;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // FIELD
  // Primitive polynomials (without the x^M term): x^8+x^4+x^3+x^2+1,
  // x^6+x+1 and x^4+x+1.
  function automatic int primitive_poly(input int degree);
    case (degree)
      8: return 'h1D;
      6: return 'h03;
      4: return 'h03;
      default: return 0;
    endcase
  endfunction

  localparam int FIELD_POLY = primitive_poly(M);
  localparam int FIELD_SIZE = 1 << M;
  localparam int FIELD_ORDER = FIELD_SIZE - 1;

  typedef logic [M-1:0] gf_t;

  function automatic gf_t gf_mul_alpha(input gf_t value);
    logic carry;
    gf_t  shifted;
    carry   = value[M-1];
    shifted = gf_t'(value << 1);
    return carry ? (shifted ^ gf_t'(FIELD_POLY)) : shifted;
  endfunction

  // alpha^exponent, exponent taken modulo 2^M - 1
  function automatic gf_t gf_antilog(input int exponent);
    gf_t value;
    value = gf_t'(1);
    for (int step = 0; step < exponent % FIELD_ORDER; step++) begin
      value = gf_mul_alpha(value);
    end
    return value;
  endfunction

  function automatic gf_t gf_mul(input gf_t left, input gf_t right);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = left;
    for (int bit_index = 0; bit_index < M; bit_index++) begin
      if (right[bit_index]) product = product ^ shifted;
      shifted = gf_mul_alpha(shifted);
    end
    return product;
  endfunction

  // Field element of codeword position p (p < 2N-1): alpha^(2N-2-p)
  function automatic int position_exponent(input int position);
    return CW_LEN - 2 - position;
  endfunction

  typedef logic [SYND_W-1:0] synd_t;

  // Syndrome contribution {P, S3, S1} of a one at codeword position p
  function automatic synd_t position_syndrome(input int position);
    gf_t s1;
    gf_t s3;
    if (position == CW_LEN - 1) return {1'b1, {(2 * M) {1'b0}}};
    s1 = gf_antilog(position_exponent(position));
    s3 = gf_antilog(3 * position_exponent(position));
    return {1'b1, s3, s1};
  endfunction

  // Contributions of every position, stepped by alpha and alpha^3 so the
  // table costs one pass
  typedef synd_t [CW_LEN-1:0] synd_table_t;

  function automatic synd_table_t build_position_syndromes();
    synd_table_t table_out;
    gf_t s1;
    gf_t s3;
    s1 = gf_t'(1);
    s3 = gf_t'(1);
    table_out[CW_LEN-1] = {1'b1, {(2 * M) {1'b0}}};
    for (int position = CW_LEN - 2; position >= 0; position--) begin
      table_out[position] = {1'b1, s3, s1};
      s1 = gf_mul_alpha(s1);
      s3 = gf_mul_alpha(gf_mul_alpha(gf_mul_alpha(s3)));
    end
    return table_out;
  endfunction

  localparam synd_table_t POSITION_SYNDROMES = build_position_syndromes();

  // SHARED TYPES
  typedef logic [SOFT_W-1:0] soft_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [$clog2(STORES)-1:0] store_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [POS_W-1:0] pos_t;

  // Decodes in the commit arbiter
  typedef struct packed {
    logic valid;
    logic row_part;  // bit of W(b+1), else of W(b)
    row_t offset;    // column of a row-part flip, row of a column-part flip
  } arbiter_flip_t;

  typedef struct packed {
    logic valid;
    synd_t syndrome;
    arbiter_flip_t [1:0] flip;
  } arbiter_decode_t;

  typedef enum logic [0:0] {
    MOD_QPSK  = 1'b0,
    MOD_16QAM = 1'b1
  } modulation_e;

endpackage
