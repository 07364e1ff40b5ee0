// Alignment-word compare and error count at one symbol offset.
module cfec_aligner_offset #(
    parameter int                   WORD_BITS      = 64,
    parameter logic [WORD_BITS-1:0] ALIGNMENT_WORD = '0,
    parameter bit                   QAM_OFFSET     = 1'b1,  // offset exists in 16QAM
    parameter int                   TOLERANCE_W    = 6
) (
    input  logic                   clk,
    input  logic [  WORD_BITS-1:0] symbols,    // sign bits of the word at this offset
    input  logic                   full,       // search window filled, stage 2
    input  logic                   qam,        // 16QAM, stage 2
    input  logic [TOLERANCE_W-1:0] tolerance,
    output logic                   match       // stage 3
);

  localparam int GROUP_BITS = 16;
  localparam int GROUPS = WORD_BITS / GROUP_BITS;
  localparam int PAIR_W = 2;
  localparam int QUAD_W = 3;
  localparam int OCTET_W = 4;
  localparam int GROUP_COUNT_W = $clog2(GROUP_BITS + 1);
  localparam int HALF_COUNT_W = GROUP_COUNT_W + 1;
  localparam int COUNT_W = $clog2(WORD_BITS + 1);

  if (GROUPS != 4 || GROUPS * GROUP_BITS != WORD_BITS) begin : g_bad_word
    $error("cfec_aligner_offset: the count tree needs a word of four 16-bit groups");
  end

  // GROUP COUNTS
  logic [  WORD_BITS-1:0]                    difference;
  logic [WORD_BITS/2-1:0][       PAIR_W-1:0] pair_count;
  logic [WORD_BITS/4-1:0][       QUAD_W-1:0] quad_count;
  logic [WORD_BITS/8-1:0][      OCTET_W-1:0] octet_count;
  logic [     GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [     GROUPS-1:0][GROUP_COUNT_W-1:0] partial;

  assign difference = symbols ^ ALIGNMENT_WORD;

  for (genvar pair = 0; pair < WORD_BITS / 2; pair++) begin : g_pair
    assign pair_count[pair] = PAIR_W'(difference[2*pair]) + PAIR_W'(difference[2*pair+1]);
  end

  for (genvar quad = 0; quad < WORD_BITS / 4; quad++) begin : g_quad
    assign quad_count[quad] = QUAD_W'(pair_count[2*quad]) + QUAD_W'(pair_count[2*quad+1]);
  end

  for (genvar octet = 0; octet < WORD_BITS / 8; octet++) begin : g_octet
    assign octet_count[octet] = OCTET_W'(quad_count[2*octet]) + OCTET_W'(quad_count[2*octet+1]);
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assign group_count[group] = GROUP_COUNT_W'(octet_count[2*group])
        + GROUP_COUNT_W'(octet_count[2*group+1]);
  end

  always_ff @(posedge clk) begin
    partial <= group_count;
  end

  // TOTAL AND THRESHOLD
  logic [        1:0][HALF_COUNT_W-1:0] half_count;
  logic [COUNT_W-1:0]                   total;

  assign half_count[0] = HALF_COUNT_W'(partial[0]) + HALF_COUNT_W'(partial[1]);
  assign half_count[1] = HALF_COUNT_W'(partial[2]) + HALF_COUNT_W'(partial[3]);
  assign total = COUNT_W'(half_count[0]) + COUNT_W'(half_count[1]);

  always_ff @(posedge clk) begin
    match <= full && total <= COUNT_W'(tolerance) && (!qam || QAM_OFFSET);
  end

endmodule
