// Payload extraction of drained blocks into stream beats, with correction counts per block.
module cfec_deframer
  import cfec_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           cfec_drain_if.sink   drain,
           cfec_block_if.sink   block,
           cfec_axis_if.source  beats,
           cfec_status_if.drain status,
    output logic                dropped_beat  // a beat of a block outside any frame
);

  // GEOMETRY
  localparam int GROUP_BITS = ROWS_PER_WRITE * PAYLOAD_BITS;  // payload of one row group
  localparam int SPAN_W = TDATA_W + GROUP_BITS;
  localparam int FILL_W = $clog2(TDATA_W);
  localparam int LAST_GROUP = WRITES_PER_BLOCK - 1;
  localparam int LAST_BLOCK = BLOCKS_PER_FRAME - 1;
  localparam int LAST_BITS = FRAME_PAYLOAD_BITS % TDATA_W;
  localparam int COUNT_W = $clog2(WRITE_BITS + 1);
  localparam int SEGMENT_COUNT_W = $clog2(SEG_BITS + 1);
  localparam int ROW_COUNT_W = $clog2(SEGMENTS * SEG_BITS + 1);
  localparam int PHASE_W = 3;

  // Fill offsets are multiples of the largest power of two that divides a
  // row group, so the shifter leaves out the stages below it.
  function automatic int step_bits();
    int step = 1;
    while (GROUP_BITS % (2 * step) == 0 && 2 * step <= TDATA_W) step = 2 * step;
    return step;
  endfunction

  localparam int STEP = step_bits();
  localparam int STEP_W = $clog2(STEP);
  localparam int UNITS_W = FILL_W - STEP_W;

  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [2:0] position_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [$clog2(CORES)-1:0] core_t;

  // CONSTANT TABLES
  // Tributary of row r' segment s is (r' + s) mod T, with T = 8 or 6. Index 1
  // of every table is the three-core map.
  typedef units_t [BLOCKS_PER_FRAME-1:0] fill_table_t;
  typedef phase_t [1:0][BLOCKS_PER_FRAME-1:0] position_phase_t;
  typedef phase_t [1:0][WRITES_PER_BLOCK-1:0] group_phase_t;
  typedef core_t [1:0][TRIBS-1:0][ROWS_PER_WRITE-1:0][SEGMENTS-1:0] core_table_t;

  function automatic int tributaries(input int three_core);
    return three_core != 0 ? 6 : TRIBS;
  endfunction

  function automatic fill_table_t fill_table();
    fill_table_t table_out;
    for (int position = 0; position < BLOCKS_PER_FRAME; position++) begin
      table_out[position] = units_t'((position * WRITES_PER_BLOCK * GROUP_BITS % TDATA_W) / STEP);
    end
    return table_out;
  endfunction

  function automatic position_phase_t position_phase_table();
    position_phase_t table_out;
    for (int three = 0; three < 2; three++) begin
      for (int position = 0; position < BLOCKS_PER_FRAME; position++) begin
        table_out[three][position] = phase_t'(position * N % tributaries(three));
      end
    end
    return table_out;
  endfunction

  function automatic group_phase_t group_phase_table();
    group_phase_t table_out;
    for (int three = 0; three < 2; three++) begin
      for (int group = 0; group < WRITES_PER_BLOCK; group++) begin
        table_out[three][group] = phase_t'(group * ROWS_PER_WRITE % tributaries(three));
      end
    end
    return table_out;
  endfunction

  function automatic core_table_t core_table();
    core_table_t table_out;
    table_out = '0;
    for (int three = 0; three < 2; three++) begin
      for (int phase = 0; phase < tributaries(three); phase++) begin
        for (int row = 0; row < ROWS_PER_WRITE; row++) begin
          for (int segment = 0; segment < SEGMENTS; segment++) begin
            table_out[three][phase][row][segment] =
                core_t'((phase + row + segment) % tributaries(three) / POLS);
          end
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TKEEP_W-1:0] last_keep();
    logic [TKEEP_W-1:0] keep;
    for (int index = 0; index < TKEEP_W; index++) begin
      keep[index] = LAST_BITS == 0 || 8 * index < LAST_BITS;
    end
    return keep;
  endfunction

  localparam fill_table_t FILL_AT_BLOCK = fill_table();
  localparam position_phase_t POSITION_PHASE = position_phase_table();
  localparam group_phase_t GROUP_PHASE = group_phase_table();
  localparam core_table_t SEGMENT_CORE = core_table();
  localparam logic [TKEEP_W-1:0] LAST_KEEP = last_keep();

  // BLOCK STATE
  logic                 group_first;
  logic                 group_last;
  logic                 frame_open;  // a frame has started and its last group is still to come
  logic                 block_in_frame;
  logic                 block_flagged;
  logic                 block_three_core;
  position_t            block_position;
  units_t               fill;

  logic                 current_in_frame;
  logic                 current_flagged;
  logic                 current_three_core;
  logic                 current_frame_start;
  logic                 current_restart;
  logic                 current_close;
  position_t            current_position;
  units_t               current_fill;
  logic                 frame_last_group;
  logic      [FILL_W:0] fill_after;

  assign group_first = drain.row_group == '0;
  assign group_last  = drain.row_group == 4'(LAST_GROUP);

  // The descriptor is read with the first row group of its block
  always_comb begin
    current_in_frame    = block_in_frame;
    current_flagged     = block_flagged;
    current_three_core  = block_three_core;
    current_position    = block_position;
    current_fill        = fill;
    current_frame_start = 1'b0;
    current_restart     = 1'b0;
    current_close       = 1'b0;
    if (group_first) begin
      current_flagged    = block.flagged;
      current_three_core = block.three_core;
      if (block.frame_start) begin
        current_in_frame    = 1'b1;
        current_position    = '0;
        current_fill        = '0;
        current_frame_start = 1'b1;
        current_restart     = 1'b1;
        current_close       = frame_open;
      end else if (frame_open) begin
        current_in_frame = 1'b1;
        current_position = block_position + 3'd1;
      end else begin
        current_in_frame = 1'b0;
        current_position = block.frame_block;
        current_fill     = FILL_AT_BLOCK[block.frame_block];
        current_restart  = 1'b1;
      end
    end
  end

  assign frame_last_group = group_last && current_position == position_t'(LAST_BLOCK);
  assign fill_after = {current_fill, STEP_W'(0)} + (FILL_W + 1)'(GROUP_BITS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open     <= 1'b0;
      block_in_frame <= 1'b0;
      block_position <= '0;
      fill           <= '0;
    end else if (drain.valid) begin
      block_in_frame <= current_in_frame;
      block_position <= current_position;
      fill           <= fill_after[FILL_W-1:STEP_W];
      if (current_frame_start) begin
        frame_open <= 1'b1;
      end
      if (frame_last_group) begin
        frame_open <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain.valid && group_first) begin
      block_flagged    <= current_flagged;
      block_three_core <= current_three_core;
    end
  end

  // PAYLOAD SHIFT
  logic [GROUP_BITS-1:0] payload;
  logic [    SPAN_W-1:0] shifted;

  for (genvar row = 0; row < ROWS_PER_WRITE; row++) begin : g_payload
    assign payload[row*PAYLOAD_BITS+:PAYLOAD_BITS] = drain.bits[row][PAYLOAD_BITS-1:0];
  end

  cfec_deframer_shifter #(
      .IN_W    (GROUP_BITS),
      .OUT_W   (SPAN_W),
      .STEP    (STEP),
      .AMOUNT_W(UNITS_W)
  ) u_shifter (
      .data   (payload),
      .amount (current_fill),
      .shifted(shifted)
  );

  logic              packed_valid;
  logic              packed_crosses;  // the group completes a beat
  logic              packed_remainder;  // bits are left over after that beat
  logic              packed_restart;  // bits held from earlier groups are not continued
  logic              packed_frame_start;
  logic              packed_frame_last;
  logic              packed_close;  // a frame start cut the open frame short
  logic              packed_flagged;
  logic              packed_drop;
  logic [SPAN_W-1:0] packed_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_valid <= 1'b0;
    end else begin
      packed_valid <= drain.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (drain.valid) begin
      packed_crosses     <= fill_after[FILL_W];
      packed_remainder   <= fill_after[FILL_W-1:0] != '0;
      packed_restart     <= current_restart;
      packed_frame_start <= current_frame_start;
      packed_frame_last  <= frame_last_group;
      packed_close       <= current_close;
      packed_flagged     <= current_flagged;
      packed_drop        <= !current_in_frame;
      packed_bits        <= shifted;
    end
  end

  // BEAT ASSEMBLY
  logic [TDATA_W-1:0] pending;
  logic               pending_flagged;
  logic               pending_drop;
  logic               flush;  // the frame's last bits wait in pending
  logic               next_first;  // the next beat of the open frame is its first
  logic [ SPAN_W-1:0] combined;
  logic               combined_flagged;

  assign combined = (packed_restart ? SPAN_W'(0) : SPAN_W'(pending)) | packed_bits;
  assign combined_flagged = (!packed_restart && pending_flagged) || packed_flagged;

  logic               emit;
  logic               emit_drop;
  logic               emit_last;
  logic               emit_closing;
  logic               emit_flagged;
  logic               emit_full;
  logic [TDATA_W-1:0] emit_data;

  // At most one beat leaves per clock. A flushed or closed beat is taken from
  // the bits held before this group, which always restarts in that clock
  // because the first group of a frame never fills a beat.
  always_comb begin
    emit         = 1'b0;
    emit_drop    = 1'b0;
    emit_last    = 1'b0;
    emit_closing = 1'b0;
    emit_flagged = 1'b0;
    emit_full    = 1'b1;
    emit_data    = pending;
    if (flush) begin
      emit         = 1'b1;
      emit_drop    = pending_drop;
      emit_last    = 1'b1;
      emit_flagged = pending_flagged;
      emit_full    = 1'b0;
    end else if (packed_valid && packed_close) begin
      emit         = 1'b1;
      emit_last    = 1'b1;
      emit_closing = 1'b1;
      emit_flagged = pending_flagged;
    end else if (packed_valid && (packed_crosses || packed_frame_last)) begin
      emit         = 1'b1;
      emit_drop    = packed_drop;
      emit_last    = packed_frame_last && !(packed_crosses && packed_remainder);
      emit_flagged = combined_flagged;
      emit_full    = packed_crosses;
      emit_data    = combined[TDATA_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush        <= 1'b0;
      next_first   <= 1'b0;
      beats.tvalid <= 1'b0;
      dropped_beat <= 1'b0;
    end else begin
      flush        <= packed_valid && packed_frame_last && packed_crosses && packed_remainder;
      beats.tvalid <= emit && !emit_drop;
      dropped_beat <= emit && emit_drop;
      if (packed_valid && packed_frame_start) begin
        next_first <= 1'b1;
      end else if (emit && !emit_drop) begin
        next_first <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (packed_valid) begin
      if (packed_crosses) begin
        pending         <= TDATA_W'(combined[SPAN_W-1:TDATA_W]);
        pending_flagged <= packed_remainder && packed_flagged;
      end else begin
        pending         <= combined[TDATA_W-1:0];
        pending_flagged <= combined_flagged;
      end
      pending_drop <= packed_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      beats.tdata  <= emit_data;
      beats.tkeep  <= emit_full ? '1 : LAST_KEEP;
      beats.tlast  <= emit_last;
      beats.tfirst <= next_first;
      beats.tuser  <= {emit_closing, emit_flagged};
    end
  end

  // CORRECTION COUNTS
  // Popcounts per row and segment, then per core and row, then per core and
  // group, then per core and block.
  typedef logic [ROWS_PER_WRITE-1:0][SEGMENTS-1:0][SEGMENT_COUNT_W-1:0] segment_counts_t;
  typedef logic [CORES-1:0][ROWS_PER_WRITE-1:0][ROW_COUNT_W-1:0] row_counts_t;
  typedef logic [CORES-1:0][COUNT_W-1:0] group_counts_t;
  typedef logic [CORES-1:0][BLOCK_COUNT_W-1:0] block_counts_t;

  typedef struct packed {
    logic first;
    logic last;
    logic flagged;
  } group_tag_t;

  function automatic logic [SEGMENT_COUNT_W-1:0] popcount(input logic [SEG_BITS-1:0] value);
    logic [SEGMENT_COUNT_W-1:0] total;
    total = '0;
    for (int index = 0; index < SEG_BITS; index++) begin
      total = total + SEGMENT_COUNT_W'(value[index]);
    end
    return total;
  endfunction

  logic [PHASE_W:0] phase_sum;
  phase_t current_phase;

  assign phase_sum = POSITION_PHASE[current_three_core][current_position]
      + GROUP_PHASE[current_three_core][drain.row_group];
  assign current_phase = phase_sum >= (PHASE_W + 1)'(tributaries(
      int'(current_three_core)
  )) ? PHASE_W'(phase_sum - (PHASE_W + 1)'(tributaries(
      int'(current_three_core)
  ))) : PHASE_W'(phase_sum);

  logic                          segment_valid;
  group_tag_t                    segment_tag;
  logic                          segment_three_core;
  logic            [PHASE_W-1:0] segment_phase;
  segment_counts_t               segment_ones;
  segment_counts_t               segment_zeros;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segment_valid <= 1'b0;
    end else begin
      segment_valid <= drain.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (drain.valid) begin
      segment_tag        <= '{first: group_first, last: group_last, flagged: current_flagged};
      segment_three_core <= current_three_core;
      segment_phase      <= current_phase;
      for (int row = 0; row < ROWS_PER_WRITE; row++) begin
        for (int segment = 0; segment < SEGMENTS; segment++) begin
          segment_ones[row][segment] <= popcount(
              drain.flips[row][segment*SEG_BITS+:SEG_BITS] & drain.bits[row][segment*SEG_BITS+:SEG_BITS]
          );
          segment_zeros[row][segment] <= popcount(
              drain.flips[row][segment*SEG_BITS+:SEG_BITS] & ~drain.bits[row][segment*SEG_BITS+:SEG_BITS]
          );
        end
      end
    end
  end

  logic        row_valid;
  group_tag_t  row_tag;
  row_counts_t row_ones;
  row_counts_t row_zeros;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= segment_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (segment_valid) begin
      row_tag <= segment_tag;
      for (int core = 0; core < CORES; core++) begin
        for (int row = 0; row < ROWS_PER_WRITE; row++) begin
          logic [ROW_COUNT_W-1:0] ones;
          logic [ROW_COUNT_W-1:0] zeros;
          ones  = '0;
          zeros = '0;
          for (int segment = 0; segment < SEGMENTS; segment++) begin
            if (SEGMENT_CORE[segment_three_core][segment_phase][row][segment] == core_t'(core)) begin
              ones  = ones + ROW_COUNT_W'(segment_ones[row][segment]);
              zeros = zeros + ROW_COUNT_W'(segment_zeros[row][segment]);
            end
          end
          row_ones[core][row]  <= ones;
          row_zeros[core][row] <= zeros;
        end
      end
    end
  end

  logic          group_valid;
  group_tag_t    group_tag;
  group_counts_t group_ones;
  group_counts_t group_zeros;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else begin
      group_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      group_tag <= row_tag;
      for (int core = 0; core < CORES; core++) begin
        logic [COUNT_W-1:0] ones;
        logic [COUNT_W-1:0] zeros;
        ones  = '0;
        zeros = '0;
        for (int row = 0; row < ROWS_PER_WRITE; row++) begin
          ones  = ones + COUNT_W'(row_ones[core][row]);
          zeros = zeros + COUNT_W'(row_zeros[core][row]);
        end
        group_ones[core]  <= ones;
        group_zeros[core] <= zeros;
      end
    end
  end

  // BLOCK TOTALS
  // A block is reported once, with the sums of all its row groups, so that
  // the counters never hold part of a block. A drain cut short by rst_n never
  // reaches its last group and is not reported.
  block_counts_t block_ones;
  block_counts_t block_zeros;
  block_counts_t total_ones;
  block_counts_t total_zeros;
  logic          block_done;

  assign block_done = group_valid && group_tag.last;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      total_ones[core] = (group_tag.first ? BLOCK_COUNT_W'(0) : block_ones[core])
          + BLOCK_COUNT_W'(group_ones[core]);
      total_zeros[core] = (group_tag.first ? BLOCK_COUNT_W'(0) : block_zeros[core])
          + BLOCK_COUNT_W'(group_zeros[core]);
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      block_ones  <= total_ones;
      block_zeros <= total_zeros;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.block_decoded       <= 1'b0;
      status.block_uncorrectable <= 1'b0;
      status.corrected_ones      <= '0;
      status.corrected_zeros     <= '0;
    end else begin
      status.block_decoded       <= block_done;
      status.block_uncorrectable <= block_done && group_tag.flagged;
      status.corrected_ones      <= block_done ? total_ones : '0;
      status.corrected_zeros     <= block_done ? total_zeros : '0;
    end
  end

endmodule
