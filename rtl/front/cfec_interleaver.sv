// Cross-core interleaver that turns deskewed data clocks into row writes.
module cfec_interleaver
  import cfec_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          cfec_cfg_if.unit    cfg,
          cfec_deskew_if.sink in,
          cfec_fill_if.source fill
);

  // GEOMETRY
  localparam int WRITES_PER_FRAME = BLOCKS_PER_FRAME * WRITES_PER_BLOCK;
  localparam int WRITE_W = $clog2(WRITES_PER_FRAME);
  localparam int DATA_CLOCK_W = $clog2(DATA_CLOCKS_3);
  localparam int GEARBOX_CLOCKS = 4;  // three-core clock words per gearbox cycle, data_clock[1:0]
  localparam int GEARBOX_WRITES = 3;  // row writes per gearbox cycle
  localparam int FOUR_PHASES = ROWS_PER_WRITE >= SEGMENTS ? 1 : SEGMENTS / ROWS_PER_WRITE;
  localparam int TERMS = FOUR_PHASES + GEARBOX_WRITES;
  localparam int STREAM_BITS = 2 * TRIB_BITS;

  // SOURCE TABLES
  // Bit q of a tributary stream is bit q of the clock word before the newest
  // for q < TRIB_BITS, and bit q - TRIB_BITS of the newest word otherwise.
  function automatic int four_core_tributary(input int phase, input int row, input int segment);
    return ((phase * ROWS_PER_WRITE + row) % SEGMENTS + segment) % TRIBS;
  endfunction

  function automatic int three_core_tributary(input int phase, input int row, input int segment);
    return ((phase * ROWS_PER_WRITE + row) % 6 + segment) % 6;
  endfunction

  // Segments of a tributary in one write, listed by row then segment
  function automatic int segments_before(input int phase, input int tributary, input int row,
                                         input int segment);
    int count;
    count = 0;
    for (int listed_row = 0; listed_row < ROWS_PER_WRITE; listed_row++) begin
      for (int listed_segment = 0; listed_segment < SEGMENTS; listed_segment++) begin
        if ((listed_row < row || (listed_row == row && listed_segment < segment))
            && three_core_tributary(
                phase, listed_row, listed_segment
            ) == tributary) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  function automatic int segments_in_write(input int phase, input int tributary);
    return segments_before(phase, tributary, ROWS_PER_WRITE, 0);
  endfunction

  // Stream position of the first bit a write takes, within the gearbox cycle
  function automatic int cycle_offset(input int phase, input int tributary);
    int bits;
    bits = 0;
    for (int earlier = 0; earlier < phase; earlier++) begin
      bits += segments_in_write(earlier, tributary) * SEG_BITS;
    end
    return bits;
  endfunction

  // Stream bit of the first column of a gearbox segment, whose later columns
  // step by the tributary's segment count in the write
  function automatic int three_core_start(input int phase, input int row, input int segment);
    int tributary;
    tributary = three_core_tributary(phase, row, segment);
    return cycle_offset(
        phase, tributary
    ) + segments_before(
        phase, tributary, row, segment
    ) - phase * TRIB_BITS;
  endfunction

  // A write of the gearbox reads only the clock word captured last and the one
  // before, so two registers per lane hold the whole cycle
  function automatic bit gearbox_fits();
    for (int tributary = 0; tributary < 6; tributary++) begin
      if (cycle_offset(GEARBOX_WRITES, tributary) != GEARBOX_CLOCKS * TRIB_BITS) return 1'b0;
      for (int phase = 0; phase < GEARBOX_WRITES; phase++) begin
        if (cycle_offset(
                phase, tributary
            ) < phase * TRIB_BITS || cycle_offset(
                phase + 1, tributary
            ) > (phase + 2) * TRIB_BITS) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Which of the two clock words of a lane a gearbox write touches
  function automatic bit three_core_touches(input int phase, input int core, input int word);
    int first;
    int last;
    int wanted;
    wanted = word == 0 ? phase + 1 : phase;
    for (int polarization = 0; polarization < POLS; polarization++) begin
      first = cycle_offset(phase, core * POLS + polarization);
      last  = cycle_offset(phase + 1, core * POLS + polarization) - 1;
      if (first / TRIB_BITS <= wanted && last / TRIB_BITS >= wanted) return 1'b1;
    end
    return 1'b0;
  endfunction

  if (!gearbox_fits()) begin : g_bad_gearbox
    $error("cfec_interleaver: the three-core gearbox does not fit two clock words at N = %0d", N);
  end

  // CAPTURE
  soft_t [1:0][CORES-1:0][CORE_BITS-1:0] words;
  logic [1:0][CORES-1:0] word_erased;
  logic three_core_frame;
  logic [1:0] rel_threshold_frame;
  logic discontinuity_frame;
  logic missed_frame;
  logic in_frame;
  logic [DATA_CLOCK_W-1:0] data_clock;
  logic [DATA_CLOCK_W-1:0] data_clock_next;
  logic [WRITE_W-1:0] write_count;
  logic three_core_next;
  logic [1:0] rel_threshold_next;
  logic write_now;
  logic write_pending;
  logic [TERMS-1:0] write_select;
  logic [WRITE_W-1:0] write_number;
  logic write_discontinuity;
  logic write_missed;
  logic write_three_core;
  logic [1:0] write_rel_threshold;

  assign data_clock_next = in.frame_start ? '0 : data_clock + 1'b1;
  assign three_core_next = in.frame_start ? in.three_core : three_core_frame;
  assign rel_threshold_next = in.frame_start ? in.rel_threshold : rel_threshold_frame;
  assign write_now = in.valid && (in.frame_start || in_frame)
      && (!three_core_next || data_clock_next[1:0] != 2'd0)
      && (in.frame_start || int'(write_count) < WRITES_PER_FRAME);

  always_ff @(posedge clk) begin
    if (in.valid) begin
      words[0] <= in.soft_bits;
      words[1] <= words[0];
      word_erased[0] <= in.erased | in.substituted;
      word_erased[1] <= word_erased[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      three_core_frame <= 1'b0;
      rel_threshold_frame <= 2'd3;
      discontinuity_frame <= 1'b0;
      missed_frame <= 1'b0;
      data_clock <= '0;
      write_count <= '0;
      write_pending <= 1'b0;
      write_select <= '0;
      write_number <= '0;
      write_discontinuity <= 1'b0;
      write_missed <= 1'b0;
      write_three_core <= 1'b0;
      write_rel_threshold <= 2'd3;
    end else begin
      write_pending <= write_now;
      if (in.valid && in.frame_start) begin
        in_frame <= 1'b1;
        three_core_frame <= in.three_core;
        rel_threshold_frame <= in.rel_threshold;
        discontinuity_frame <= in.discontinuity;
        missed_frame <= in.frame_missed;
      end
      if (in.valid && (in.frame_start || in_frame)) begin
        data_clock <= data_clock_next;
      end
      if (in.valid && in.frame_start) begin
        write_count <= WRITE_W'(write_now);
      end else if (write_now) begin
        write_count <= write_count + 1'b1;
      end
      if (write_now) begin
        write_number <= in.frame_start ? '0 : write_count;
        write_discontinuity <= in.frame_start ? in.discontinuity : discontinuity_frame;
        write_missed <= in.frame_start ? in.frame_missed : missed_frame;
        write_three_core <= three_core_next;
        write_rel_threshold <= rel_threshold_next;
        for (int term = 0; term < TERMS; term++) begin
          if (three_core_next) begin
            write_select[term] <= term >= FOUR_PHASES
                && term - FOUR_PHASES == int'(data_clock_next[1:0]) - 1;
          end else begin
            write_select[term] <= term < FOUR_PHASES
                && term == int'(data_clock_next[1:0]) % FOUR_PHASES;
          end
        end
      end
    end
  end

  // TRIBUTARY STREAMS
  soft_t [TRIBS-1:0][STREAM_BITS-1:0] streams;

  for (genvar tributary = 0; tributary < TRIBS; tributary++) begin : g_stream
    localparam int CORE = tributary / POLS;
    localparam int FIRST = (tributary % POLS) * TRIB_BITS;

    assign streams[tributary] = {
      words[0][CORE][FIRST+:TRIB_BITS], words[1][CORE][FIRST+:TRIB_BITS]
    };
  end

  // ROW SELECT
  soft_t [ROWS_PER_WRITE-1:0][N-1:0] rows_next;

  for (genvar row = 0; row < ROWS_PER_WRITE; row++) begin : g_row
    for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
      soft_t [TERMS-1:0][SEG_BITS-1:0] terms;

      for (genvar phase = 0; phase < FOUR_PHASES; phase++) begin : g_four
        localparam int TRIBUTARY = four_core_tributary(phase, row, segment);
        soft_t [SEG_BITS-1:0] slice;

        always_comb begin
          for (int offset = 0; offset < SEG_BITS; offset++) begin
            slice[offset] = streams[TRIBUTARY][TRIB_BITS+offset*ROWS_PER_WRITE+row];
          end
        end

        assign terms[phase] = slice;
      end

      for (genvar phase = 0; phase < GEARBOX_WRITES; phase++) begin : g_three
        localparam int TRIBUTARY = three_core_tributary(phase, row, segment);
        localparam int START = three_core_start(phase, row, segment);
        localparam int STRIDE = segments_in_write(phase, TRIBUTARY);
        soft_t [SEG_BITS-1:0] slice;

        always_comb begin
          for (int offset = 0; offset < SEG_BITS; offset++) begin
            slice[offset] = streams[TRIBUTARY][START+offset*STRIDE];
          end
        end

        assign terms[FOUR_PHASES+phase] = slice;
      end

      cfec_interleaver_select #(
          .TERMS(TERMS),
          .WIDTH(SEG_BITS * SOFT_W)
      ) u_select (
          .terms (terms),
          .select(write_select),
          .out   (rows_next[row][segment*SEG_BITS+:SEG_BITS])
      );
    end
  end

  // ERASURE MARK
  logic [GEARBOX_WRITES-1:0][CORES-2:0][1:0] touched;
  logic write_erased;

  for (genvar phase = 0; phase < GEARBOX_WRITES; phase++) begin : g_touch_phase
    for (genvar lane = 0; lane < CORES - 1; lane++) begin : g_touch_lane
      for (genvar word = 0; word < 2; word++) begin : g_touch_word
        if (three_core_touches(phase, lane, word)) begin : g_touch
          assign touched[phase][lane][word] = write_select[FOUR_PHASES+phase]
              && word_erased[word][lane];
        end else begin : g_no_touch
          assign touched[phase][lane][word] = 1'b0;
        end
      end
    end
  end

  assign write_erased = (!write_three_core && |word_erased[0]) || |touched;

  // FLUSH
  // At full size the read side decides a resynchronization just before the
  // last write of the frame it has read, so the strobe waits for that write.
  // At reduced size the 16 overhead clocks put the decision after it, and
  // the strobe follows the decision.
  logic last_write;  // the write on fill is the last of its frame
  logic frame_open;  // a frame has started and its last write is not out
  logic frame_closed;  // that write is out, and no flush or frame followed
  logic flush_wanted;  // a resynchronization waits for the last write

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write   <= 1'b0;
      frame_open   <= 1'b0;
      frame_closed <= 1'b0;
      flush_wanted <= 1'b0;
      fill.flush   <= 1'b0;
    end else begin
      fill.flush <= 1'b0;
      if (write_pending) begin
        last_write <= int'(write_number) == WRITES_PER_FRAME - 1;
      end

      if (fill.valid && last_write) begin
        fill.flush   <= flush_wanted || in.resync;
        frame_open   <= 1'b0;
        frame_closed <= !(flush_wanted || in.resync);
        flush_wanted <= 1'b0;
      end else if (in.resync && frame_closed) begin
        fill.flush   <= 1'b1;
        frame_closed <= 1'b0;
      end else if (in.resync && frame_open) begin
        flush_wanted <= 1'b1;
      end

      if (write_pending && write_number == '0) begin
        frame_open   <= 1'b1;
        frame_closed <= 1'b0;
      end
    end
  end

  // FILL OUTPUT
  always_ff @(posedge clk) begin
    if (write_pending) begin
      fill.rows <= rows_next;
      fill.write_index <= write_number[3:0];
      fill.block_start <= write_number[3:0] == 4'd0;
      fill.frame_start <= write_number == '0;
      fill.erased <= write_erased;
      fill.discontinuity <= write_number == '0 && write_discontinuity;
      fill.frame_missed <= write_number == '0 && write_missed;
      fill.three_core <= write_three_core;
      fill.rel_threshold <= write_rel_threshold;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill.valid <= 1'b0;
    end else begin
      fill.valid <= write_pending;
    end
  end

endmodule
