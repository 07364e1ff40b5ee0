// Reference models of the payload stream and the output FIFO rules.
package cfec_output_reference;
  import cfec_pkg::*;

  localparam int BLOCK_BITS = N * PAYLOAD_BITS;
  localparam int BEATS_PER_FRAME = (FRAME_PAYLOAD_BITS + TDATA_W - 1) / TDATA_W;

  typedef struct {
    logic [TDATA_W-1:0] data;
    logic [TKEEP_W-1:0] keep;
    logic               last;
    logic [TUSER_W-1:0] user;
  } beat_t;

  typedef struct {
    bit [N-1:0] bits[N];
    bit [N-1:0] flips[N];
    bit         flagged;
    bit         frame_start;
    int         frame_block;
    bit         three_core;
  } block_t;

  typedef struct {
    longint ones[CORES];
    longint zeros[CORES];
    bit     flagged;
  } block_count_t;

  function automatic logic [TKEEP_W-1:0] keep_of(int bits);
    logic [TKEEP_W-1:0] keep;
    for (int index = 0; index < TKEEP_W; index++) keep[index] = 8 * index < bits;
    return keep;
  endfunction

  // Logical core of bit (row, column) of the block at a frame position
  function automatic int core_of(int position, int row, int column, bit three_core);
    int tributaries;
    tributaries = three_core ? 6 : TRIBS;
    return ((position * N + row) + column / SEG_BITS) % tributaries / POLS;
  endfunction

  // PAYLOAD STREAM
  // Frames are built from whole blocks. Beats the deframer must emit are
  // queued in order, and counts are kept as totals.
  class payload_model;
    beat_t expected[$];
    bit frame_open;
    int blocks_in_frame;
    bit frame_bits[FRAME_PAYLOAD_BITS];
    bit block_flagged[BLOCKS_PER_FRAME];
    int bits_in_frame;
    int beats_sent;  // beats of the open frame already queued
    longint dropped_beats;
    longint corrected_ones[CORES];
    longint corrected_zeros[CORES];
    longint frames;
    longint early_closes;

    block_count_t counted[$];  // corrections of each block, in drain order

    function beat_t make_beat(int beat, int valid_bits);
      beat_t result;
      result.data = '0;
      result.user = '0;
      for (int index = 0; index < valid_bits; index++) begin
        int q;
        q = beat * TDATA_W + index;
        result.data[index] = frame_bits[q];
        if (block_flagged[q/BLOCK_BITS]) result.user[TUSER_FLAGGED] = 1'b1;
      end
      result.keep = valid_bits == TDATA_W ? '1 : keep_of(valid_bits);
      result.last = 1'b0;
      return result;
    endfunction

    // Queue every beat whose bits have all arrived
    function void queue_full_beats();
      while ((beats_sent + 1) * TDATA_W <= bits_in_frame) begin
        expected.push_back(make_beat(beats_sent, TDATA_W));
        beats_sent++;
      end
    endfunction

    function void datapath_reset();
      frame_open = 1'b0;
    endfunction

    function void add_block(block_t block);
      int position;
      block_count_t count;

      if (block.frame_start) begin
        // A frame cut short is closed with the bits it holds
        if (frame_open) begin
          beat_t closing;
          closing = make_beat(beats_sent, bits_in_frame - beats_sent * TDATA_W);
          closing.keep = '1;
          closing.last = 1'b1;
          closing.user[TUSER_TRUNCATED] = 1'b1;
          expected.push_back(closing);
          early_closes++;
        end
        frame_open = 1'b1;
        blocks_in_frame = 0;
        bits_in_frame = 0;
        beats_sent = 0;
        block_flagged = '{default: 0};
      end
      position = frame_open ? blocks_in_frame : block.frame_block;

      count.ones = '{default: 0};
      count.zeros = '{default: 0};
      count.flagged = block.flagged;
      for (int row = 0; row < N; row++) begin
        for (int column = 0; column < N; column++) begin
          if (block.flips[row][column]) begin
            if (block.bits[row][column]) begin
              corrected_ones[core_of(position, row, column, block.three_core)]++;
              count.ones[core_of(position, row, column, block.three_core)]++;
            end else begin
              corrected_zeros[core_of(position, row, column, block.three_core)]++;
              count.zeros[core_of(position, row, column, block.three_core)]++;
            end
          end
        end
      end
      counted.push_back(count);

      if (!frame_open) begin
        // Beats whose last bit lies in this block
        int first_bit;
        int end_bit;
        first_bit = position * BLOCK_BITS;
        end_bit   = first_bit + BLOCK_BITS;
        for (int beat = 0; beat < BEATS_PER_FRAME; beat++) begin
          int last_bit;
          last_bit = (beat + 1) * TDATA_W - 1;
          if (last_bit >= FRAME_PAYLOAD_BITS) last_bit = FRAME_PAYLOAD_BITS - 1;
          if (last_bit >= first_bit && last_bit < end_bit) dropped_beats++;
        end
        return;
      end

      block_flagged[blocks_in_frame] = block.flagged;
      for (int row = 0; row < N; row++) begin
        for (int column = 0; column < PAYLOAD_BITS; column++) begin
          frame_bits[bits_in_frame] = block.bits[row][column];
          bits_in_frame++;
        end
      end
      blocks_in_frame++;
      queue_full_beats();
      if (blocks_in_frame == BLOCKS_PER_FRAME) begin
        if (beats_sent * TDATA_W < FRAME_PAYLOAD_BITS) begin
          expected.push_back(make_beat(beats_sent, FRAME_PAYLOAD_BITS - beats_sent * TDATA_W));
          beats_sent++;
        end
        expected[$].last = 1'b1;
        frame_open = 1'b0;
        frames++;
      end
    endfunction
  endclass

  // OUTPUT FIFO RULES
  // Stepped once a clock with the values sampled at the edge. The occupancy is
  // the count of beats written and not yet taken at the port, as it stood at
  // the start of the clock.
  class fifo_model;
    beat_t  queue          [$];
    int     held;
    bit     awaiting_first;
    bit     dropping;
    bit     open_frame;
    bit     close_pending;
    longint truncations;
    longint dropped;
    longint reset_closures;

    function new();
      interface_reset();
    endfunction

    function void interface_reset();
      queue.delete();
      held = 0;
      awaiting_first = 1'b1;
      dropping = 1'b0;
      open_frame = 1'b0;
      close_pending = 1'b0;
    endfunction

    function void write(beat_t beat);
      queue.push_back(beat);
      held++;
      open_frame = !beat.last;
    endfunction

    // pop: the port took a beat in this clock
    function void step(bit rst_n, bit arrive_valid, bit first, beat_t beat, bit pop);
      bit arrive;
      bit discard;
      bit handled;
      int held_before;

      held_before = held;
      arrive = arrive_valid && rst_n;
      discard = arrive && !first && (awaiting_first || dropping);
      handled = arrive && !discard;
      if (arrive && first) awaiting_first = 1'b0;
      if (discard) begin
        dropped++;
        if (beat.last) dropping = 1'b0;
      end

      if (close_pending && held_before != OUT_FIFO_DEPTH) begin
        beat_t closing;
        closing.data = '0;
        closing.keep = '1;
        closing.last = 1'b1;
        closing.user = '1;
        write(closing);
        close_pending = 1'b0;
        reset_closures++;
        if (handled) begin
          dropped++;
          truncations++;
          dropping = !beat.last;
        end
      end else if (handled) begin
        if (close_pending || held_before == OUT_FIFO_DEPTH) begin
          dropped++;
          truncations++;
          dropping = !beat.last;
        end else if (held_before == OUT_FIFO_DEPTH - 1 && !beat.last) begin
          beat.last = 1'b1;
          beat.user = '1;
          write(beat);
          truncations++;
          dropping = 1'b1;
        end else begin
          write(beat);
          if (beat.user[TUSER_TRUNCATED]) truncations++;
          dropping = 1'b0;
        end
      end else if (!rst_n && open_frame) begin
        close_pending = 1'b1;
      end
      if (pop) held--;
    endfunction
  endclass

endpackage
