package cfec_tb_pkg;
  import cfec_pkg::*;

  localparam int SAMPLES_W = CORES * LANES * SAMPLE_W;
  localparam int FACTORS_W = TRIBS * 8;
  localparam int BLOCK_PAYLOAD = N * PAYLOAD_BITS;
  localparam int LATENCY_LIMIT = 200;

  // MODEL AND CHANNEL
  import "DPI-C" function int cfec_dpi_open(
    input string path,
    input int n
  );
  import "DPI-C" function longint cfec_dpi_case(input string key);
  import "DPI-C" function void cfec_dpi_clock(
    input int rst_n,
    output bit valid,
    output bit strobe,
    output bit [SAMPLES_W-1:0] in_i,
    output bit [SAMPLES_W-1:0] in_q,
    output bit [FACTORS_W-1:0] factor
  );
  import "DPI-C" function void cfec_dpi_run_on(input int clocks);
  import "DPI-C" function void cfec_dpi_apply(
    input int mode,
    input int align,
    input int deskew,
    input int quant,
    input int fault
  );
  import "DPI-C" function int cfec_dpi_identify(input bit [TDATA_W-1:0] data);
  import "DPI-C" function void cfec_dpi_resync();
  import "DPI-C" function void cfec_dpi_interface_reset(input int lead);
  import "DPI-C" function int cfec_dpi_interface_reset_due();
  import "DPI-C" function void cfec_dpi_hold(input int on);
  import "DPI-C" function void cfec_dpi_trace_resyncs(input int on);
  import "DPI-C" function int cfec_dpi_restart_frames();
  import "DPI-C" function longint cfec_dpi_valid_clock();
  import "DPI-C" function longint cfec_dpi_next_boundary();
  import "DPI-C" function int cfec_dpi_next_frame();
  import "DPI-C" function int cfec_dpi_status(output int mask);
  import "DPI-C" function int cfec_dpi_apply_pending();
  import "DPI-C" function int cfec_dpi_irq();
  import "DPI-C" function int cfec_dpi_last_discontinuity();
  import "DPI-C" function longint cfec_dpi_event(input int which);
  import "DPI-C" function longint cfec_dpi_activity(input int which);
  import "DPI-C" function int cfec_dpi_frames();
  import "DPI-C" function int cfec_dpi_expected(
    input int index,
    input int beat,
    output bit [TDATA_W-1:0] data,
    output int keep_bytes,
    output int last,
    output int flagged,
    output int frame_count,
    output int beats
  );
  import "DPI-C" function int cfec_dpi_payload(
    input int frame_count,
    input int beat,
    output bit [TDATA_W-1:0] data
  );
  import "DPI-C" function longint cfec_dpi_block_sent(
    input int frame_count,
    input int block
  );
  import "DPI-C" function int cfec_dpi_block_reasons(
    input int index,
    input int block
  );
  import "DPI-C" function longint cfec_dpi_counter(
    input longint blocks,
    input int which
  );
  import "DPI-C" function longint cfec_dpi_blocks_drained();
  import "DPI-C" function int cfec_dpi_counted_at_reset(input longint blocks);
  import "DPI-C" function longint cfec_dpi_reset_mark();
  import "DPI-C" function int cfec_dpi_reset_split();
  import "DPI-C" function longint cfec_dpi_decoder_event(input int which);
  import "DPI-C" function int cfec_dpi_flip_frame(input int k);
  import "DPI-C" function int cfec_dpi_spoiled_bits(
    input int frame,
    input int core
  );
  import "DPI-C" function void cfec_dpi_close();
  import "DPI-C" function longint cfec_dpi_step();
  import "DPI-C" function int cfec_dpi_request_apply(
    input longint clock,
    input int mode,
    input int align,
    input int deskew,
    input int quant,
    input int fault
  );
  import "DPI-C" function int cfec_dpi_request_resync(input longint clock);
  import "DPI-C" function int cfec_dpi_synced_at(input longint clock);
  import "DPI-C" function int cfec_dpi_apply_pending_at(input longint clock);
  import "DPI-C" function int cfec_dpi_active_quant();
  import "DPI-C" function int cfec_dpi_edge_total();
  import "DPI-C" function longint cfec_dpi_edge(
    input int k,
    output int cause
  );
  import "DPI-C" function longint cfec_dpi_forecast(
    input int cause,
    input longint after,
    input int clocks
  );

  typedef enum {
    BEAT_DATA,
    BEAT_DATAPATH_RESET,  // rst_n fell here, reset_boundary holds the model's frame count
    BEAT_INTERFACE_RESET  // presetn fell here, the open frame is abandoned
  } beat_kind_e;

  typedef struct {
    beat_kind_e         kind;
    logic [TDATA_W-1:0] data;
    logic [TKEEP_W-1:0] keep;
    logic               last;
    logic [TUSER_W-1:0] user;
    longint             offered;         // clock in which the beat was first offered
    int                 reset_boundary;
  } beat_t;

  typedef struct {
    int     index;    // stream frame
    int     frame;    // transmitter frame
    int     block;
    longint latency;
  } latency_t;

  function automatic logic [TKEEP_W-1:0] keep_mask(int bytes);
    logic [TKEEP_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < TKEEP_W; i++) mask[i] = i < bytes;
    return mask;
  endfunction

  typedef enum {
    CHOICE_OPEN,   // fits every beat compared so far
    CHOICE_ENDED,  // fits up to a closing beat or a reset mark
    CHOICE_FAILED
  } choice_e;

  // SCOREBOARD
  class cfec_scoreboard;
    localparam int SKIP_AHEAD = 8;

    beat_t    queue                                                                [$];
    int       errors;
    int       checked_beats;
    int       flagged_beats;
    int       frames_done;
    int       truncations;
    int       reset_closures;
    int       skipped_frames;
    longint   dropped_beats;  // beats the model made that the sink never saw
    int       unchecked_after_reset;
    longint   max_latency;
    int       latency_blocks;
    latency_t latencies                                                            [$];

    int       frame_index;  // expected stream index of the open frame
    int       beat_index;  // next beat of the open frame
    int       frame_count;  // transmitter frame of the open frame
    bit       allow_skip;  // whole frames may be missing (truncation, presetn)
    bit       after_reset;  // frames before reset_boundary may be missing or cut
    bit       unknown_frame;  // a frame cut by rst_n that the model never finished
    bit       measure_latency;
    int       reset_boundary;
    int       error_prints;
    bit       draining;  // no beat will follow and the model has run on
    bit       flagged_frame[int];  // transmitter frames with a flagged beat
    bit       finished_frame[int];  // transmitter frames taken whole
    logic [BLOCKS_PER_FRAME-1:0] flagged_blocks[int];  // flagged at their middle beat, per transmitter frame
    logic [BLOCKS_PER_FRAME-1:0] wrong_blocks[int];  // a payload bit wrong, flagged or not

    // Frozen-core limit, the blocks of one frame that may leave unflagged and wrong
    int       limit_frame;  // transmitter frame, -1 none
    bit [BLOCKS_PER_FRAME-1:0] limit_blocks;
    bit [BLOCKS_PER_FRAME-1:0] limit_wrong;  // blocks of the limit seen unflagged and wrong

    // Frame choice after a truncation, one entry per candidate model frame
    bit       choosing;
    choice_e  choice_state[SKIP_AHEAD+1];
    int       choice_position[SKIP_AHEAD+1];  // next queued beat to compare
    int       choice_frame[SKIP_AHEAD+1];  // model frame it is compared with
    int       choice_beat[SKIP_AHEAD+1];

    function new();
      max_latency = -1;
      measure_latency = 1'b1;
      draining = 1'b0;
      limit_frame = -1;
      limit_blocks = '0;
      limit_wrong = '0;
    endfunction

    // Payload bits of a beat that lie in the blocks of the limit
    function bit [TDATA_W-1:0] limit_mask(int beat);
      bit [TDATA_W-1:0] mask;
      mask = '0;
      for (int i = 0; i < TDATA_W; i++) begin
        int block;
        block = (beat * TDATA_W + i) / BLOCK_PAYLOAD;
        mask[i] = block < BLOCKS_PER_FRAME && limit_blocks[block];
      end
      return mask;
    endfunction

    // Blocks of the limit that hold a differing bit of a beat
    function void note_limit_blocks(int beat, bit [TDATA_W-1:0] difference);
      for (int i = 0; i < TDATA_W; i++) begin
        if (difference[i]) limit_wrong[(beat*TDATA_W+i)/BLOCK_PAYLOAD] = 1'b1;
      end
    endfunction

    function void note_wrong_blocks(int frame, int beat, bit [TDATA_W-1:0] difference);
      if (!wrong_blocks.exists(frame)) wrong_blocks[frame] = '0;
      for (int block = 0; block < BLOCKS_PER_FRAME; block++) begin
        int low;
        int high;
        bit [TDATA_W-1:0] span;
        low  = block * BLOCK_PAYLOAD - beat * TDATA_W;
        high = low + BLOCK_PAYLOAD;
        if (high <= 0 || low >= TDATA_W) continue;
        if (low < 0) low = 0;
        span = {TDATA_W{1'b1}} << low;
        if (high < TDATA_W) span &= ~({TDATA_W{1'b1}} << high);
        if ((difference & span) != '0) wrong_blocks[frame][block] = 1'b1;
      end
    endfunction

    function void error(string text);
      errors++;
      if (error_prints < 20) begin
        $display("%t ERROR scoreboard: %s", $time, text);
        error_prints++;
      end
    endfunction

    function void push(beat_t beat);
      queue.push_back(beat);
    endfunction

    // Frame whose first beat equals this one, from frame_index to last.
    // waiting is set when the model has not finished a frame in that range.
    function int find_frame(beat_t beat, int last, output bit waiting);
      bit [TDATA_W-1:0] data;
      int keep_bytes, is_last, flagged, count, beats;
      waiting = 1'b0;
      for (int index = frame_index; index <= last; index++) begin
        if (cfec_dpi_expected(
                index, 0, data, keep_bytes, is_last, flagged, count, beats
            ) == 0) begin
          waiting = 1'b1;
          return -1;
        end
        if (data == beat.data) return index;
      end
      return -1;
    endfunction

    // A model frame from after a queued rst_n can never come before it
    function bit after_queued_reset(int index);
      foreach (queue[i]) begin
        if (queue[i].kind == BEAT_DATAPATH_RESET && queue[i].reset_boundary <= index) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Compare the queued beats with the model's frames from this candidate on.
    // Returns 1 while the model has not finished the frame it needs.
    function bit follow_choice(int candidate);
      bit [TDATA_W-1:0] data;
      int keep_bytes, last, flagged, count, beats;
      while (choice_state[candidate] == CHOICE_OPEN &&
             choice_position[candidate] < queue.size()) begin
        beat_t beat;
        beat = queue[choice_position[candidate]];
        if (beat.kind != BEAT_DATA) begin
          choice_state[candidate] = CHOICE_ENDED;
          return 1'b0;
        end

        if (cfec_dpi_expected(
                choice_frame[candidate],
                choice_beat[candidate],
                data,
                keep_bytes,
                last,
                flagged,
                count,
                beats
            ) == 0) begin
          if (draining || after_queued_reset(choice_frame[candidate])) begin
            choice_state[candidate] = CHOICE_FAILED;
            return 1'b0;
          end
          return 1'b1;
        end

        if (beat.user[TUSER_TRUNCATED]) begin
          choice_state[candidate] = beat.data == data && beat.last ? CHOICE_ENDED : CHOICE_FAILED;
          return 1'b0;
        end
        if (beat.data != data || beat.keep != keep_mask(keep_bytes) || beat.last != (last != 0) ||
            beat.user[TUSER_FLAGGED] != (flagged != 0)) begin
          choice_state[candidate] = CHOICE_FAILED;
          return 1'b0;
        end

        choice_position[candidate]++;
        if (last != 0) begin
          choice_frame[candidate]++;
          choice_beat[candidate] = 0;
        end else begin
          choice_beat[candidate]++;
        end
      end
      return 1'b0;
    endfunction

    // After a truncation or presetn the sink may miss whole frames, and
    // erased frames can be equal beat for beat. The design's frames up to the
    // next closing beat or reset mark must then be consecutive model frames,
    // so every candidate start is followed through all of them. A candidate
    // is never taken before the model has finished the frames it needs, and
    // among candidates that the beats cannot tell apart the earliest is taken.
    // Returns 0 while the queued beats or the model's frames do not decide.
    function bit choose_frame(output int found);
      int fitting;
      bit undecided;
      bit model_behind;
      found = -1;
      if (!choosing) begin
        for (int c = 0; c <= SKIP_AHEAD; c++) begin
          choice_state[c] = CHOICE_OPEN;
          choice_position[c] = 0;
          choice_frame[c] = frame_index + c;
          choice_beat[c] = 0;
        end
        choosing = 1'b1;
      end

      fitting      = 0;
      undecided    = 1'b0;
      model_behind = 1'b0;
      for (int c = 0; c <= SKIP_AHEAD; c++) begin
        if (follow_choice(c)) model_behind = 1'b1;
        if (choice_state[c] != CHOICE_FAILED) begin
          fitting++;
          if (found < 0) found = frame_index + c;
          if (choice_state[c] == CHOICE_OPEN) undecided = 1'b1;
        end
      end
      if (model_behind || (fitting > 1 && undecided && !draining)) return 1'b0;

      choosing = 1'b0;
      return 1'b1;
    endfunction

    // Beats the model made for frames the sink never saw
    function void drop_frames(int first, int last);
      bit [TDATA_W-1:0] data;
      int keep_bytes, is_last, flagged, count, beats;
      for (int index = first; index < last; index++) begin
        if (cfec_dpi_expected(
                index, 0, data, keep_bytes, is_last, flagged, count, beats
            ) != 0) begin
          dropped_beats += longint'(beats);
        end
      end
      skipped_frames += last - first;
    endfunction

    function void close_frame();
      frame_index++;
      beat_index = 0;
    endfunction

    // The output stage closes the frame that rst_n cut before any later
    // frame, so every frame after the closing beat was read after the reset.
    // Erased frames from before it can equal the first of them beat for beat.
    function void close_reset_frame();
      reset_closures++;
      if (frame_index < reset_boundary) frame_index = reset_boundary;
      after_reset = 1'b0;
    endfunction

    // Returns 0 while the model has not finished the frame this beat needs
    function bit step(beat_t beat);
      bit [TDATA_W-1:0] expected_data;
      bit [TDATA_W-1:0] payload;
      bit transmitted;
      int keep_bytes, last, flagged, count, beats;

      // Reset marks
      if (beat.kind == BEAT_DATAPATH_RESET) begin
        after_reset = 1'b1;
        reset_boundary = beat.reset_boundary;
        return 1'b1;
      end
      if (beat.kind == BEAT_INTERFACE_RESET) begin
        if (beat_index > 0) close_frame();
        unknown_frame = 1'b0;
        allow_skip = 1'b1;
        return 1'b1;
      end

      // Frame start after a reset or a truncation
      if (beat_index == 0 && !unknown_frame && (after_reset || allow_skip)) begin
        int found;
        bit waiting;
        found   = -1;
        waiting = 1'b0;
        if (after_reset) begin
          found = find_frame(beat, reset_boundary, waiting);
          if (found < 0 && waiting) return 1'b0;
        end else begin
          if (!choose_frame(found)) return 1'b0;

          // A failed choice falls back to the first beat to show where it differs
          if (found < 0) begin
            error($sformatf(
                  "the frames after stream index %0d fit no run of consecutive expected frames",
                  frame_index
                  ));
            found = find_frame(beat, frame_index + SKIP_AHEAD, waiting);
          end
        end
        if (found >= 0) begin
          drop_frames(frame_index, found);
          frame_index = found;
          allow_skip  = 1'b0;
          if (found >= reset_boundary) after_reset = 1'b0;
        end else if (after_reset) begin
          unknown_frame = 1'b1;
        end else begin
          error($sformatf("frame start matches no expected frame from stream index %0d", frame_index
                ));
          allow_skip = 1'b0;
        end
      end

      // A frame the model never finished: only its close is checked
      if (unknown_frame) begin
        if (beat.user[TUSER_TRUNCATED]) begin
          if (beat.data != '0 || beat.keep != '1 || !beat.last) begin
            error("closing beat after rst_n is not an empty tlast beat");
          end
          unknown_frame = 1'b0;
          beat_index = 0;
          close_reset_frame();
        end else begin
          if (beat.last) error("a frame cut by rst_n ended without the truncation flag");
          unchecked_after_reset++;
          beat_index++;
        end
        return 1'b1;
      end

      if (cfec_dpi_expected(
              frame_index, beat_index, expected_data, keep_bytes, last, flagged, count, beats
          ) == 0) begin
        return 1'b0;
      end
      frame_count = count;

      // Closing beats
      if (beat.user[TUSER_TRUNCATED]) begin
        bit reset_closure;
        if (!beat.last) error("closing beat without tlast");
        reset_closure = after_reset && beat.data == '0 && beat.keep == '1;
        if (!reset_closure) begin
          truncations++;
          dropped_beats += longint'(beats) - longint'(beat_index) - 1;
          allow_skip = 1'b1;
          if (beat.data != expected_data) begin
            error($sformatf(
                  "truncated beat %0d of frame %0d differs from the model", beat_index, count));
          end
        end
        checked_beats++;
        close_frame();
        if (reset_closure) close_reset_frame();
        return 1'b1;
      end

      // Ordinary beats
      if (beat.data != expected_data) begin
        bit [TDATA_W-1:0] sent;
        bit known;
        known = cfec_dpi_payload(count, beat_index, sent) != 0;
        error($sformatf(
              "tdata of beat %0d of frame %0d (stream index %0d) differs from the model in %0d bits%s",
              beat_index,
              count,
              frame_index,
              $countones(
                  beat.data ^ expected_data
              ),
              !known ? "" : (expected_data == sent ? ", the model's beat is the payload"
                                                             : ", the model's beat is not the payload")
              ));
        if (beat_index == 0) begin
          $display("%t scoreboard: the design's frame is nearest to transmitted frame %0d", $time,
                   cfec_dpi_identify(beat.data));
        end
      end
      if (beat.keep != keep_mask(keep_bytes)) begin
        error($sformatf("tkeep of beat %0d of frame %0d is %h", beat_index, count, beat.keep));
      end
      if (beat.last != (last != 0)) begin
        error($sformatf("tlast of beat %0d of frame %0d is %0d", beat_index, count, beat.last));
      end
      if (beat.user[TUSER_FLAGGED] != (flagged != 0)) begin
        error($sformatf(
              "tuser[0] of beat %0d of frame %0d is %0d, the model says %0d",
              beat_index,
              count,
              beat.user[TUSER_FLAGGED],
              flagged
              ));
      end

      // Unflagged beats carry the transmitted payload
      transmitted = cfec_dpi_payload(count, beat_index, payload) != 0;
      if (transmitted && beat.data != payload) note_wrong_blocks(count, beat_index, beat.data ^ payload);
      if (!beat.user[TUSER_FLAGGED]) begin
        if (!transmitted) begin
          error($sformatf("frame %0d was never transmitted", count));
        end else if (count == limit_frame) begin
          bit [TDATA_W-1:0] difference;
          bit [TDATA_W-1:0] allowed;
          difference = beat.data ^ payload;
          allowed = limit_mask(beat_index);
          if ((difference & ~allowed) != '0) begin
            error($sformatf(
                  "unflagged beat %0d of frame %0d differs from the transmitted payload outside the limit's blocks",
                  beat_index,
                  count
                  ));
          end
          note_limit_blocks(beat_index, difference & allowed);
        end else if (beat.data != payload) begin
          error($sformatf(
                "unflagged beat %0d of frame %0d differs from the transmitted payload",
                beat_index,
                count
                ));
        end
      end else begin
        flagged_beats++;
        flagged_frame[count] = 1'b1;
      end

      // Block flags, each from the beat that holds the block's middle payload bit
      for (int block = 0; block < BLOCKS_PER_FRAME; block++) begin
        if ((block * BLOCK_PAYLOAD + BLOCK_PAYLOAD / 2) / TDATA_W == beat_index) begin
          if (!flagged_blocks.exists(count)) flagged_blocks[count] = '0;
          if (beat.user[TUSER_FLAGGED]) flagged_blocks[count][block] = 1'b1;
        end
      end

      // Latency of every block ending in this beat
      for (int block = 0; block < BLOCKS_PER_FRAME; block++) begin
        if (((block + 1) * BLOCK_PAYLOAD - 1) / TDATA_W == beat_index) begin
          longint sent;
          sent = cfec_dpi_block_sent(count, block);
          if (sent >= 0 && measure_latency) begin
            longint latency;
            latency = beat.offered - (sent + 1);
            latency_blocks++;
            if (latency > max_latency) max_latency = latency;
            latencies.push_back('{frame_index, count, block, latency});
          end
        end
      end

      checked_beats++;
      beat_index++;
      if (last != 0) begin
        frames_done++;
        finished_frame[count] = 1'b1;
        close_frame();
      end
      return 1'b1;
    endfunction

    // Blocks that left later than the limit, with the worst of them
    function int late_blocks(longint limit, output latency_t worst);
      int count;
      count = 0;
      worst = '{-1, -1, -1, -1};
      foreach (latencies[i]) begin
        if (latencies[i].latency > limit) count++;
        if (latencies[i].latency > worst.latency) worst = latencies[i];
      end
      return count;
    endfunction

    // A frame that rst_n cut before the model finished it can only be
    // recognised once its reset mark is queued, because the model's frame at
    // this index will be a frame from after the reset.
    function bit cut_by_reset();
      foreach (queue[i]) begin
        if (queue[i].kind == BEAT_DATAPATH_RESET) return queue[i].reset_boundary <= frame_index;
      end
      return 1'b0;
    endfunction

    function void process();
      while (queue.size() > 0) begin
        if (!step(queue[0])) begin
          if (unknown_frame || !cut_by_reset()) break;
          unknown_frame = 1'b1;
          choosing = 1'b0;
          continue;
        end
        void'(queue.pop_front());
      end
    endfunction
  endclass

endpackage
