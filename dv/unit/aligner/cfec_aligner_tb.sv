// Framed random traffic through one aligner, checked against the word-level reference.
module cfec_aligner_tb;
  import cfec_pkg::*;
  import cfec_aligner_reference_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int RUNS = 8;
  localparam int THRESHOLD_RUNS = 8;
  localparam int THRESHOLD_PPM = 7600;  // sign flips per million at the 16QAM threshold
  localparam int ABOVE_PPM = 3200;  // and 1 dB above it
  localparam int FRAMES = N >= 128 ? 14 : 24;
  localparam int SETTLE_CYCLES = 20;
  localparam int RESTART_CYCLES = COMBINER_DEPTH + ALIGNER_DEPTH + 2;  // disable outlasts the drain
  localparam int RESET_RUNS = 2;
  localparam int RESET_DELAYS = OH_CLOCKS + 2;  // reset points swept after an alignment word
  localparam int RESET_SEGMENTS = 2 * RESET_DELAYS;
  localparam int RESET_FRAMES = RESET_SEGMENTS * 6 + 4;
  localparam int LOCK_SLACK = 2 * (OH_CLOCKS + 1) + 8;  // words by which the design may trail
  localparam int MISS_RUNS = 4;
  localparam int MISS_UNLOCK_MAX = 6;  // largest UNLOCK_CNT of a missed-word run
  localparam int MISS_FRAMES = 2 * 3 + 2 * MISS_UNLOCK_MAX + 8;  // at LOCK_CNT 3
  localparam int WATCHDOG_CYCLES = ((RUNS + THRESHOLD_RUNS) * (FRAMES + 4)
      + RESET_RUNS * RESET_FRAMES + MISS_RUNS * MISS_FRAMES)
      * (OH_CLOCKS + DATA_CLOCKS_3) * 2 + 2000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   words_checked;
  int   frames_checked;
  int   locks_lost_seen;
  int   design_lock_words;
  int   run_frames;  // frames emitted in the current run
  int   id_frames;  // frames up to the first with an accepted ID, or -1

  cfec_cfg_if cfg ();
  cfec_soft_if soft_word ();

  assign soft_word.line_valid = soft_word.valid;
  assign soft_word.modulation = cfg.modulation;
  assign soft_word.three_core = cfg.three_core;
  cfec_lane_if lane ();

  // DESIGN
  cfec_aligner u_aligner (
      .clk        (clk),
      .rst_n      (rst_n),
      .core_enable(cfg.core_enable[1]),
      .cfg        (cfg),
      .soft_in    (soft_word),
      .lane       (lane)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  aligner_reference reference;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  // TRANSMITTED STREAM
  // Each symbol is kept as its clock-word soft bits, sign bit first
  typedef logic [COMPONENTS-1:0][1:0][SOFT_W-1:0] symbol_t;

  symbol_t stream[$];
  int word_starts[$];  // first symbol of each frame's alignment word

  function automatic soft_t random_soft(bit sign);
    return {sign, 2'($urandom_range(3))};
  endfunction

  function automatic symbol_t random_symbol();
    symbol_t symbol;
    for (int component = 0; component < COMPONENTS; component++) begin
      symbol[component][0] = random_soft($urandom_range(1));
      symbol[component][1] = random_soft($urandom_range(1));
    end
    return symbol;
  endfunction

  function automatic logic [63:0] make_marker(int id, bit qam, bit three_core, int count);
    logic [63:0] marker;
    marker = '0;
    marker[3:0] = 4'(id);
    marker[4] = qam;
    marker[5] = three_core;
    marker[23:8] = 16'(count);
    marker[63:48] = ~(marker[15:0] ^ marker[31:16] ^ marker[47:32]);
    return marker;
  endfunction

  // Overhead sign bits flip at flip_ppm per million, on top of the drawn errors.
  // An exact frame carries its alignment word and marker as sent. A word_errors
  // of 0 or more sends the marker exact and that many alignment-word errors.
  function automatic void add_frame(bit qam, bit three_core, int tolerance, int id, int count,
                                    int flip_ppm, bit exact = 1'b0, int word_errors = -1);
    logic [63:0] alignment;
    logic [63:0] marker;
    int bits_per_symbol;
    int frame_symbols;
    int overhead_symbols;
    int errors_wanted;

    bits_per_symbol = qam ? 8 : 4;
    overhead_symbols = OH_BITS / bits_per_symbol;
    frame_symbols = (OH_BITS + data_clocks(three_core) * CORE_BITS) / bits_per_symbol;

    // Alignment word errors below, at and above the tolerance
    alignment = ALIGNMENT_WORD;
    case (flip_ppm > 0 || exact || word_errors >= 0 ? 19 : $urandom_range(
        19
    ))
      0, 1: errors_wanted = $urandom_range(tolerance);
      2: errors_wanted = tolerance + $urandom_range(1, 6);
      default: errors_wanted = word_errors > 0 ? word_errors : 0;
    endcase
    for (int flipped = 0; flipped < errors_wanted && flipped < 64; flipped++) begin
      int position;
      do position = $urandom_range(63); while (alignment[position] != ALIGNMENT_WORD[position]);
      alignment[position] = !alignment[position];
    end

    // Marker errors anywhere, in the ID columns, outside them, and two in one
    // ID column, which no check can see
    marker = make_marker(id, qam, three_core, count);
    case (flip_ppm > 0 || exact || word_errors >= 0 ? 19 : $urandom_range(
        19
    ))
      0, 1: marker[$urandom_range(63)] ^= 1'b1;
      2: marker[16*$urandom_range(3)+$urandom_range(3)] ^= 1'b1;
      3: marker[16*$urandom_range(3)+$urandom_range(4, 15)] ^= 1'b1;
      4: begin
        int column;
        int first_row;
        column = $urandom_range(3);
        first_row = $urandom_range(2);
        marker[16*first_row+column] ^= 1'b1;
        marker[16*$urandom_range(first_row+1, 3)+column] ^= 1'b1;
      end
      default: ;
    endcase
    for (int position = 0; position < 64; position++) begin
      if ($urandom_range(999_999) < flip_ppm) alignment[position] ^= 1'b1;
      if ($urandom_range(999_999) < flip_ppm) marker[position] ^= 1'b1;
    end

    for (int symbol = 0; symbol < frame_symbols; symbol++) begin
      symbol_t value;
      value = random_symbol();
      if (symbol < overhead_symbols) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          bit sign;
          if (symbol < WORD_SYMBOLS) sign = alignment[COMPONENTS*symbol+component];
          else if (symbol < 2 * WORD_SYMBOLS) sign = marker[COMPONENTS*(symbol-16)+component];
          else sign = 1'b0;
          value[component][0] = random_soft(sign);
          value[component][1] = random_soft(1'b0);
        end
      end
      stream.push_back(value);
    end
  endfunction

  function automatic void build_stream(bit qam, bit three_core, int tolerance, int frames,
                                       int flip_ppm);
    int id;
    int count;
    int span;
    span = symbols_per_clock(qam);
    stream.delete();
    word_starts.delete();
    repeat ($urandom_range(span * (OH_CLOCKS + DATA_CLOCKS_4))) stream.push_back(random_symbol());
    id = $urandom_range(CORES - 1);
    count = $urandom_range(65535);
    for (int frame = 0; frame < frames; frame++) begin
      int frame_id;
      frame_id = id;
      case (flip_ppm > 0 ? 29 : $urandom_range(
          29
      ))
        0: id = $urandom_range(CORES - 1);
        1: frame_id = $urandom_range(CORES, 15);
        2: frame_id = $urandom_range(CORES - 1);
        default: ;
      endcase
      // A slip moves the frame by a few symbols
      if (flip_ppm == 0 && $urandom_range(24) == 0) begin
        if ($urandom_range(1)) repeat ($urandom_range(1, span)) stream.push_back(random_symbol());
        else repeat ($urandom_range(1, span)) void'(stream.pop_back());
      end
      word_starts.push_back(stream.size());
      add_frame(qam, three_core, tolerance, frame_id, count, flip_ppm);
      count = (count + 1) % 65536;
    end
    while (stream.size() % span != 0) stream.push_back(random_symbol());
  endfunction

  function automatic word_t clock_word(bit qam, int clock);
    word_t word;
    int span;
    span = symbols_per_clock(qam);
    word = '0;
    for (int symbol = 0; symbol < span; symbol++) begin
      for (int component = 0; component < COMPONENTS; component++) begin
        for (int bit_index = 0; bit_index < (qam ? 2 : 1); bit_index++) begin
          word[word_index(qam, symbol, component, bit_index)] =
              stream[clock*span+symbol][component][bit_index];
        end
      end
    end
    return word;
  endfunction

  // CHECKS
  task automatic check_lane();
    if (lane.lock_lost) locks_lost_seen++;
    if (!lane.valid) return;
    if (!lane.locked) fail("a data clock left an unlocked lane");
    if (reference.expected.size() == 0) begin
      fail("a data clock that the reference does not expect");
      return;
    end
    begin
      lane_record_t record;
      record = reference.expected.pop_front();
      words_checked++;
      if (lane.soft_bits != record.bits || lane.erased != record.erased
          || lane.missed != record.missed) begin
        fail($sformatf(
             "data clock differs (erased %0b missed %0b, expected %0b and %0b)",
             lane.erased,
             lane.missed,
             record.erased,
             record.missed
             ));
      end
      if (lane.frame_start != record.frame_start) begin
        fail($sformatf("frame start %0b, expected %0b", lane.frame_start, record.frame_start));
      end
      if (record.frame_start) begin
        frames_checked++;
        run_frames++;
        if (id_frames < 0 && lane.core_id_valid) id_frames = run_frames;
        if (lane.frame_count != 16'(record.frame_count) || lane.count_valid != record.count_valid)
        begin
          fail($sformatf(
               "frame count %0d (valid %0b), expected %0d (valid %0b)",
               lane.frame_count,
               lane.count_valid,
               record.frame_count,
               record.count_valid
               ));
        end
        if (lane.core_id_valid != record.core_id_valid
            || (record.core_id_valid && lane.core_id != 2'(record.core_id))) begin
          fail($sformatf(
               "core ID %0d (valid %0b), expected %0d (valid %0b)",
               lane.core_id,
               lane.core_id_valid,
               record.core_id,
               record.core_id_valid
               ));
        end
      end
    end
  endtask

  // RESTART
  task automatic restart(bit through_enable, bit expect_drained, bit apply_lane);
    @(negedge clk);
    if (apply_lane) check_apply_lane();
    else check_lane();
    if (through_enable) cfg.core_enable[1] = 1'b0;
    else rst_n = 1'b0;
    soft_word.valid = 1'b0;
    repeat (RESTART_CYCLES) begin
      @(negedge clk);
      if (apply_lane) check_apply_lane();
      else check_lane();
    end
    if (expect_drained && reference.expected.size() != 0) begin
      fail("the reset cut a frame short in the reference");
    end
    reference.expected.delete();
    rst_n = 1'b1;
    cfg.core_enable[1] = 1'b1;
  endtask

  task automatic run(int index);
    bit qam;
    bit three_core;
    int clocks;
    qam = $urandom_range(1);
    three_core = $urandom_range(1);
    reference.restart();
    reference.qam = qam;
    reference.three_core = three_core;
    reference.tolerance = index == 0 ? 6 : $urandom_range(12);
    reference.lock_count = $urandom_range(4);
    reference.unlock_count = $urandom_range(4);
    reference.id_persist = $urandom_range(4);
    cfg.modulation = qam ? MOD_16QAM : MOD_QPSK;
    cfg.three_core = three_core;
    cfg.aw_tolerance = 6'(reference.tolerance);
    cfg.lock_count = 4'(reference.lock_count);
    cfg.unlock_count = 4'(reference.unlock_count);
    cfg.id_persist = 4'(reference.id_persist);
    build_stream(qam, three_core, reference.tolerance, FRAMES, 0);
    clocks = stream.size() / symbols_per_clock(qam);
    locks_lost_seen = 0;

    // Alternate runs restart through the datapath reset and through the core enable
    restart(index % 2 == 1, 1'b1, 1'b0);
    drive_stream(qam, clocks, 1'b0);
    if (reference.expected.size() != 0) begin
      fail($sformatf("run %0d: %0d data clocks never came", index, reference.expected.size()));
    end
    if (locks_lost_seen != reference.locks_lost) begin
      fail(
          $sformatf(
          "run %0d: lock lost %0d times, expected %0d", index, locks_lost_seen, reference.locks_lost
          ));
    end
    $display(
        "run %0d: %s, %0d cores, tolerance %0d, lock %0d, unlock %0d, persist %0d, %0d frames, %0d locks lost",
        index, qam ? "16QAM" : "QPSK", three_core ? 3 : 4, reference.tolerance,
        reference.lock_count, reference.unlock_count, reference.id_persist,
        reference.frames_emitted, reference.locks_lost);
  endtask

  // CORE ID AT THE 16QAM THRESHOLD
  // Overhead sign bits flip as on the inner 16QAM levels at the threshold and
  // 1 dB above it, with the default settings. Every run must accept its ID.
  int threshold_frames;
  int threshold_accepted;

  task automatic threshold_run(int index);
    int clocks;
    int flip_ppm;
    flip_ppm = index % 2 == 0 ? THRESHOLD_PPM : ABOVE_PPM;
    reference.restart();
    reference.qam = 1'b1;
    reference.three_core = 1'b0;
    reference.tolerance = 6;
    reference.lock_count = 3;
    reference.unlock_count = 4;
    reference.id_persist = 3;
    cfg.modulation = MOD_16QAM;
    cfg.three_core = 1'b0;
    cfg.aw_tolerance = 6'd6;
    cfg.lock_count = 4'd3;
    cfg.unlock_count = 4'd4;
    cfg.id_persist = 4'd3;
    build_stream(1'b1, 1'b0, 6, FRAMES, flip_ppm);
    clocks = stream.size() / symbols_per_clock(1'b1);

    restart(1'b0, 1'b0, 1'b0);
    run_frames = 0;
    id_frames  = -1;

    for (int clock = 0; clock < clocks; clock++) begin
      @(negedge clk);
      check_lane();
      drive_word(1'b1, clock);
    end
    @(negedge clk);
    check_lane();
    soft_word.valid = 1'b0;
    repeat (SETTLE_CYCLES) begin
      @(negedge clk);
      check_lane();
    end
    if (reference.expected.size() != 0) begin
      fail($sformatf(
           "threshold run %0d: %0d data clocks never came", index, reference.expected.size()));
    end
    if (id_frames < 0) begin
      fail($sformatf("threshold run %0d: no core ID accepted in %0d frames", index, run_frames));
    end else begin
      threshold_frames += id_frames;
      threshold_accepted++;
    end
    $display("threshold run %0d: %0d flips per million, ID accepted at frame %0d of %0d", index,
             flip_ppm, id_frames, run_frames);
  endtask

  // MID-TRAFFIC RESETS
  // The design has received design_lock_words words when it first shows lock,
  // so its lock must come from a candidate clock below that
  function automatic void check_lock(int segment);
    int received;
    received = reference.words.size();
    if (design_lock_words >= 0) begin
      if (reference.lock_clock >= 0 ? reference.lock_clock >= design_lock_words
          : reference.next_candidate >= design_lock_words) begin
        fail($sformatf(
             "segment %0d: locked after %0d words, the reference locks at clock %0d",
             segment,
             design_lock_words,
             reference.lock_clock
             ));
      end
    end else if (reference.lock_clock >= 0 && received > reference.lock_clock + LOCK_SLACK) begin
      fail($sformatf(
           "segment %0d: no lock %0d words after the reference locked at clock %0d",
           segment,
           received - reference.lock_clock,
           reference.lock_clock
           ));
    end
  endfunction

  task automatic drive_word(bit qam, int clock, bit combiner_erasures = 1'b1);
    word_t word;
    bit erased;
    word = clock_word(qam, clock);
    erased = 1'b0;
    if (combiner_erasures) erased = $urandom_range(29) == 0;
    soft_word.valid = 1'b1;
    soft_word.soft_bits = word;
    soft_word.erased = erased;
    reference.add_word(word, erased);
  endtask

  // rst_n falls a few clocks after an alignment word, with the next word of the
  // stream waiting in the first clock after reset. Without the reset that word
  // would be the alignment word one frame on, so stale history would lock early.
  task automatic reset_run(int index);
    bit qam;
    bit three_core;
    int span;
    int clocks;
    int frame;
    int segment;
    int reset_clock;
    int cut_unlocks;
    qam = index % 2 == 1;
    three_core = $urandom_range(1);
    span = symbols_per_clock(qam);
    reference.restart();
    reference.qam = qam;
    reference.three_core = three_core;
    reference.tolerance = $urandom_range(8);
    reference.lock_count = 2 + $urandom_range(1);
    reference.unlock_count = 1 + $urandom_range(3);
    reference.id_persist = 1 + $urandom_range(3);
    cfg.modulation = qam ? MOD_16QAM : MOD_QPSK;
    cfg.three_core = three_core;
    cfg.aw_tolerance = 6'(reference.tolerance);
    cfg.lock_count = 4'(reference.lock_count);
    cfg.unlock_count = 4'(reference.unlock_count);
    cfg.id_persist = 4'(reference.id_persist);
    build_stream(qam, three_core, reference.tolerance, RESET_FRAMES, 0);
    clocks = stream.size() / span;
    locks_lost_seen = 0;
    cut_unlocks = 0;

    restart(1'b0, 1'b0, 1'b0);
    design_lock_words = -1;

    // Reset points
    frame = 1;
    segment = 0;
    reset_clock = word_starts[frame] / span + 1;

    for (int clock = 0; clock < clocks;) begin
      @(negedge clk);
      check_lane();
      if (lane.locked && design_lock_words < 0) design_lock_words = reference.words.size();

      if (segment < RESET_SEGMENTS && clock == reset_clock) begin
        int low_clocks;
        check_lock(segment);

        // Inputs during reset are ignored, so in the second sweep they carry noise
        low_clocks = 1 + $urandom_range(2);
        rst_n = 1'b0;
        reference.expected.delete();
        repeat (low_clocks) begin
          soft_word.valid = segment >= RESET_DELAYS;
          soft_word.soft_bits = {CORE_BITS{SOFT_W'($urandom)}};
          soft_word.erased = $urandom_range(1);
          @(negedge clk);
          check_lane();
        end

        // An unlock decided just before the reset may never reach the port
        if (reference.locks_lost == locks_lost_seen + cut_unlocks + 1
            && reference.unlock_words >= 0
            && reference.words.size() - reference.unlock_words <= LOCK_SLACK) begin
          cut_unlocks++;
        end
        reference.reset();
        design_lock_words = -1;
        rst_n = 1'b1;
        drive_word(qam, clock);
        clock++;

        segment++;
        frame += reference.lock_count + 2 + $urandom_range(1);
        if (frame < word_starts.size()) begin
          reset_clock = word_starts[frame] / span + 1 + segment % RESET_DELAYS;
        end
        continue;
      end

      if ($urandom_range(99) < 80) begin
        drive_word(qam, clock);
        clock++;
      end else begin
        soft_word.valid = 1'b0;
        soft_word.soft_bits = {CORE_BITS{SOFT_W'($urandom)}};
        soft_word.erased = $urandom_range(1);
      end
    end
    @(negedge clk);
    check_lane();
    soft_word.valid = 1'b0;
    repeat (SETTLE_CYCLES) begin
      @(negedge clk);
      check_lane();
    end
    check_lock(segment);
    if (segment < RESET_SEGMENTS) begin
      fail($sformatf("reset run %0d: only %0d of %0d resets", index, segment, RESET_SEGMENTS));
    end
    if (reference.expected.size() != 0) begin
      fail($sformatf("reset run %0d: %0d data clocks never came", index, reference.expected.size()
           ));
    end
    if (locks_lost_seen + cut_unlocks != reference.locks_lost) begin
      fail($sformatf(
           "reset run %0d: lock lost %0d times and %0d cut by a reset, expected %0d",
           index,
           locks_lost_seen,
           cut_unlocks,
           reference.locks_lost
           ));
    end
    $display(
        "reset run %0d: %s, %0d cores, tolerance %0d, lock %0d, %0d resets, %0d frames, %0d locks lost, %0d cut by a reset",
        index, qam ? "16QAM" : "QPSK", three_core ? 3 : 4, reference.tolerance,
        reference.lock_count, segment, reference.frames_emitted, reference.locks_lost, cut_unlocks);
  endtask

  // APPLY BOUNDARY
  // The first frame under the new settings starts in the last word entered
  // under the old ones, so its alignment word straddles the boundary. The
  // aligner must skip it and lock on the frames that follow, which puts the
  // first frame of the new stream that it emits at max(LOCK_CNT, 1) frames
  // after the straddling one.
  localparam int APPLY_RUNS = 16;
  localparam int APPLY_OLD_FRAMES = 6;
  localparam int APPLY_NEW_FRAMES = 7;
  localparam int APPLY_GAP = 3;  // most idle clocks on each side of the boundary

  typedef struct {
    word_t bits;
    bit qam;
    bit three_core;
  } entered_word_t;

  entered_word_t entered[$];
  int new_first_count;  // frame count of the straddling frame
  int new_count_seen;  // first frame count of the new stream at the lane, or -1

  function automatic void build_exact_stream(bit qam, bit three_core, int lead, int frames, int id,
                                             int count);
    stream.delete();
    word_starts.delete();
    repeat (lead) stream.push_back(random_symbol());
    for (int frame = 0; frame < frames; frame++) begin
      word_starts.push_back(stream.size());
      add_frame(qam, three_core, 0, id, (count + frame) % 65536, 0, 1'b1);
    end
    while (stream.size() % symbols_per_clock(qam) != 0) stream.push_back(random_symbol());
  endfunction

  function automatic void enter_words(bit qam, bit three_core, int first, int last);
    for (int clock = first; clock <= last; clock++) begin
      entered.push_back('{bits: clock_word(qam, clock), qam: qam, three_core: three_core});
    end
  endfunction

  // Symbol offset of the new stream's first alignment word in the last old
  // word. Pick 0 leaves one of its symbols there and pick 1 as many as fit
  // short of the whole word. Pick 3 puts the whole word there where a clock
  // can hold it.
  function automatic int straddle_offset(bit qam, int pick);
    int span;
    int lowest;
    span   = symbols_per_clock(qam);
    lowest = span > WORD_SYMBOLS - 1 ? span - WORD_SYMBOLS + 1 : 0;
    if (pick == 0) return span - 1;
    if (pick == 1) return lowest;
    if (pick == 2 || span < WORD_SYMBOLS) return $urandom_range(span - 1, lowest);
    return $urandom_range(span - WORD_SYMBOLS);
  endfunction

  task automatic check_apply_lane();
    check_lane();
    if (lane.valid && lane.frame_start && lane.count_valid && new_count_seen < 0
        && 16'(lane.frame_count - 16'(new_first_count)) < 16'(APPLY_NEW_FRAMES)) begin
      new_count_seen = lane.frame_count;
    end
  endtask

  task automatic idle_clock();
    @(negedge clk);
    check_apply_lane();
    soft_word.valid = 1'b0;
    soft_word.soft_bits = {CORE_BITS{SOFT_W'($urandom)}};
    soft_word.erased = $urandom_range(1);
    cfg.modulation = $urandom_range(1) ? MOD_16QAM : MOD_QPSK;
    cfg.three_core = $urandom_range(1);
  endtask

  // Runs cycle through QPSK to 16QAM, 16QAM to QPSK, a change of core count
  // alone, and a change of both, and through the offset picks
  task automatic apply_run(int index);
    bit old_qam;
    bit old_three;
    bit new_qam;
    bit new_three;
    int offset;
    int id;
    int old_count;
    int cut;
    int boundary;
    int wanted_count;
    case (index % 4)
      0: begin
        old_qam   = 1'b0;
        new_qam   = 1'b1;
        old_three = $urandom_range(1);
        new_three = old_three;
      end
      1: begin
        old_qam   = 1'b1;
        new_qam   = 1'b0;
        old_three = $urandom_range(1);
        new_three = old_three;
      end
      2: begin
        old_qam   = $urandom_range(1);
        new_qam   = old_qam;
        old_three = $urandom_range(1);
        new_three = !old_three;
      end
      default: begin
        old_qam   = $urandom_range(1);
        new_qam   = !old_qam;
        old_three = $urandom_range(1);
        new_three = !old_three;
      end
    endcase
    offset = straddle_offset(new_qam, index / 4);

    reference.restart();
    reference.qam = old_qam;
    reference.three_core = old_three;
    reference.tolerance = $urandom_range(8);
    reference.lock_count = $urandom_range(4);
    reference.unlock_count = 1 + $urandom_range(3);
    reference.id_persist = $urandom_range(4);
    cfg.aw_tolerance = 6'(reference.tolerance);
    cfg.lock_count = 4'(reference.lock_count);
    cfg.unlock_count = 4'(reference.unlock_count);
    cfg.id_persist = 4'(reference.id_persist);
    id = $urandom_range(CORES - 1);
    old_count = $urandom_range(65535);
    new_first_count = (old_count + 32768) % 65536;
    new_count_seen = -1;
    locks_lost_seen = 0;

    // Old frames cut inside the last one, and then the first word of the new
    // stream entered under the old settings
    entered.delete();
    build_exact_stream(old_qam, old_three, $urandom_range(
                       symbols_per_clock(old_qam) * (OH_CLOCKS + DATA_CLOCKS_4)), APPLY_OLD_FRAMES,
                       id, old_count);
    cut = word_starts[APPLY_OLD_FRAMES-1] / symbols_per_clock(old_qam) +
        $urandom_range(OH_CLOCKS + data_clocks(old_three) - 2, 1);
    enter_words(old_qam, old_three, 0, cut - 1);
    build_exact_stream(new_qam, new_three, offset, APPLY_NEW_FRAMES, id, new_first_count);
    entered.push_back('{bits: clock_word(new_qam, 0), qam: old_qam, three_core: old_three});
    boundary = entered.size();
    enter_words(new_qam, new_three, 1, stream.size() / symbols_per_clock(new_qam) - 1);

    restart(1'b0, 1'b0, 1'b1);

    // Idle clocks come anywhere, and in runs of up to APPLY_GAP next to the
    // last old word and the first new one
    for (int word = 0; word < entered.size(); word++) begin
      int gaps;
      if (word >= boundary - 1 && word <= boundary + 1) gaps = $urandom_range(APPLY_GAP);
      else gaps = $urandom_range(99) < 20 ? 1 : 0;
      repeat (gaps) idle_clock();

      @(negedge clk);
      check_apply_lane();
      cfg.modulation = entered[word].qam ? MOD_16QAM : MOD_QPSK;
      cfg.three_core = entered[word].three_core;
      if (entered[word].qam != reference.qam || entered[word].three_core != reference.three_core)
      begin
        reference.change_settings(entered[word].qam, entered[word].three_core);
      end
      soft_word.valid = 1'b1;
      soft_word.soft_bits = entered[word].bits;
      soft_word.erased = $urandom_range(29) == 0;
      reference.add_word(entered[word].bits, soft_word.erased);
    end
    repeat (SETTLE_CYCLES) idle_clock();

    if (reference.expected.size() != 0) begin
      fail($sformatf("apply run %0d: %0d data clocks never came", index, reference.expected.size()
           ));
    end
    if (locks_lost_seen != reference.locks_lost) begin
      fail($sformatf(
           "apply run %0d: lock lost %0d times, expected %0d",
           index,
           locks_lost_seen,
           reference.locks_lost
           ));
    end
    wanted_count = (new_first_count + (reference.lock_count > 1 ? reference.lock_count : 1)) % 65536;
    if (new_count_seen != wanted_count) begin
      fail($sformatf(
           "apply run %0d: first frame after the apply has count %0d, expected %0d",
           index,
           new_count_seen,
           wanted_count
           ));
    end
    $display(
        "apply run %0d: %s %0d cores to %s %0d cores, offset %0d, lock %0d, first new frame %0d, %0d locks lost",
        index, old_qam ? "16QAM" : "QPSK", old_three ? 3 : 4, new_qam ? "16QAM" : "QPSK",
        new_three ? 3 : 4, offset, reference.lock_count, 16'(new_count_seen - new_first_count),
        reference.locks_lost);
  endtask

  // MISSED WORDS IN LOCK
  // After the lock come runs of 1, 2 and UNLOCK_CNT - 1 missed alignment
  // words, each closed by a match, and then a run of UNLOCK_CNT that unlocks
  // the lane before it relocks. The combiner erases nothing, so every data
  // clock of a frame that missed in lock must leave marked missed and
  // unerased, with the soft bits that check_lane holds against the stream,
  // every other frame in lock unmarked, and the frame whose miss unlocks not
  // at all.
  typedef enum {
    FRAME_SKIPPED,
    FRAME_CLEAN,
    FRAME_MISSED
  } frame_outcome_e;

  frame_outcome_e miss_outcomes[$];
  bit miss_words[$];  // the frame's alignment word is sent beyond AW_TOL
  int miss_clocks[$];  // data clocks seen per frame
  int miss_first_count;
  int miss_frame;  // frame at the lane, or -1

  // Lengths of the tolerated runs of misses, 0 standing for UNLOCK_CNT - 1
  localparam int MISS_LENGTHS[3] = '{1, 2, 0};

  function automatic void add_outcome(frame_outcome_e outcome, bit missed);
    miss_outcomes.push_back(outcome);
    miss_words.push_back(missed);
  endfunction

  // Only the frame that completes the lock leaves the lane
  function automatic void add_lock_frames(int lock_frames);
    for (int frame = 0; frame < lock_frames; frame++) begin
      add_outcome(frame == lock_frames - 1 ? FRAME_CLEAN : FRAME_SKIPPED, 1'b0);
    end
  endfunction

  task automatic check_miss_lane();
    check_lane();
    if (!lane.valid) return;
    if (lane.frame_start) begin
      miss_frame = int'(16'(lane.frame_count - 16'(miss_first_count)));
      if (!lane.count_valid || miss_frame >= miss_outcomes.size()) begin
        fail($sformatf("missed-word run: frame count %0d is not of this run", lane.frame_count));
        miss_frame = -1;
      end else if (miss_outcomes[miss_frame] == FRAME_SKIPPED) begin
        fail($sformatf("missed-word run: frame %0d left the lane", miss_frame));
      end
    end
    if (miss_frame < 0) return;
    if (lane.missed != (miss_outcomes[miss_frame] == FRAME_MISSED)) begin
      fail($sformatf(
           "missed-word run: data clock %0d of %s frame %0d has missed mark %0b",
           miss_clocks[miss_frame],
           miss_outcomes[miss_frame] == FRAME_MISSED ? "missed" : "matched",
           miss_frame,
           lane.missed
           ));
    end
    if (lane.erased) begin
      fail($sformatf(
           "missed-word run: data clock %0d of frame %0d is erased",
           miss_clocks[miss_frame],
           miss_frame
           ));
    end
    miss_clocks[miss_frame]++;
  endtask

  // STREAM DRIVE
  // About one clock in five is idle, with junk on the port. The missed-word runs
  // check that no frame leaves erased, so the combiner erases nothing there.
  task automatic check_stream_lane(bit missed_words);
    if (missed_words) check_miss_lane();
    else check_lane();
  endtask

  task automatic drive_stream(bit qam, int clocks, bit missed_words);
    for (int clock = 0; clock < clocks;) begin
      @(negedge clk);
      check_stream_lane(missed_words);
      if ($urandom_range(99) < 80) begin
        drive_word(qam, clock, !missed_words);
        clock++;
      end else begin
        soft_word.valid = 1'b0;
        soft_word.soft_bits = {CORE_BITS{SOFT_W'($urandom)}};
        soft_word.erased = $urandom_range(1);
      end
    end
    @(negedge clk);
    check_stream_lane(missed_words);
    soft_word.valid = 1'b0;
    repeat (SETTLE_CYCLES) begin
      @(negedge clk);
      check_stream_lane(missed_words);
    end
  endtask

  // Runs 0 and 1 are QPSK and runs 2 and 3 16QAM, with odd runs off a clock
  // boundary
  task automatic miss_run(int index);
    bit qam;
    bit three_core;
    int span;
    int offset;
    int lock_frames;
    int id;
    int clocks;
    int missed_frames;
    qam = index >= 2;
    three_core = $urandom_range(1);
    span = symbols_per_clock(qam);
    offset = index % 2 == 1 ? $urandom_range(1, span - 1) : 0;
    reference.restart();
    reference.qam = qam;
    reference.three_core = three_core;
    reference.tolerance = $urandom_range(8);
    reference.lock_count = $urandom_range(3);
    reference.unlock_count = 4 + $urandom_range(MISS_UNLOCK_MAX - 4);
    reference.id_persist = $urandom_range(4);
    cfg.modulation = qam ? MOD_16QAM : MOD_QPSK;
    cfg.three_core = three_core;
    cfg.aw_tolerance = 6'(reference.tolerance);
    cfg.lock_count = 4'(reference.lock_count);
    cfg.unlock_count = 4'(reference.unlock_count);
    cfg.id_persist = 4'(reference.id_persist);
    lock_frames = reference.lock_count > 1 ? reference.lock_count : 1;

    // Frame outcomes
    miss_outcomes.delete();
    miss_words.delete();
    add_lock_frames(lock_frames);
    add_outcome(FRAME_CLEAN, 1'b0);
    foreach (MISS_LENGTHS[group]) begin
      int misses;
      misses = MISS_LENGTHS[group] > 0 ? MISS_LENGTHS[group] : reference.unlock_count - 1;
      repeat (misses) add_outcome(FRAME_MISSED, 1'b1);
      add_outcome(FRAME_CLEAN, 1'b0);
    end
    repeat (reference.unlock_count - 1) add_outcome(FRAME_MISSED, 1'b1);
    add_outcome(FRAME_SKIPPED, 1'b1);
    add_lock_frames(lock_frames);
    repeat (2) add_outcome(FRAME_CLEAN, 1'b0);

    // Frames
    id = $urandom_range(CORES - 1);
    miss_first_count = $urandom_range(65535);
    stream.delete();
    word_starts.delete();
    repeat (span * $urandom_range(1, 8) + offset) stream.push_back(random_symbol());
    miss_clocks.delete();
    missed_frames = 0;
    foreach (miss_outcomes[frame]) begin
      int word_errors;
      word_errors = miss_words[frame] ? reference.tolerance + $urandom_range(1, 6) :
          $urandom_range(reference.tolerance);
      if (miss_outcomes[frame] == FRAME_MISSED) missed_frames++;
      word_starts.push_back(stream.size());
      add_frame(qam, three_core, reference.tolerance, id, (miss_first_count + frame) % 65536, 0,
                1'b0, word_errors);
      miss_clocks.push_back(0);
    end
    while (stream.size() % span != 0) stream.push_back(random_symbol());
    repeat (span) stream.push_back(random_symbol());
    clocks = stream.size() / span;
    miss_frame = -1;

    // A lock lost at the restart belongs to the run before
    restart(index % 2 == 1, 1'b1, 1'b0);
    locks_lost_seen = 0;
    drive_stream(qam, clocks, 1'b1);

    if (reference.expected.size() != 0) begin
      fail($sformatf(
           "missed-word run %0d: %0d data clocks never came", index, reference.expected.size()));
    end
    if (locks_lost_seen != 1 || reference.locks_lost != 1) begin
      fail($sformatf(
           "missed-word run %0d: lock lost %0d times, the reference %0d, expected once",
           index,
           locks_lost_seen,
           reference.locks_lost
           ));
    end
    foreach (miss_outcomes[frame]) begin
      int wanted;
      wanted = miss_outcomes[frame] == FRAME_SKIPPED ? 0 : data_clocks(three_core);
      if (miss_clocks[frame] != wanted) begin
        fail($sformatf(
             "missed-word run %0d: frame %0d left %0d data clocks, expected %0d",
             index,
             frame,
             miss_clocks[frame],
             wanted
             ));
      end
    end
    $display(
        "missed-word run %0d: %s, %0d cores, offset %0d, tolerance %0d, lock %0d, unlock %0d, %0d frames, %0d missed",
        index, qam ? "16QAM" : "QPSK", three_core ? 3 : 4, offset, reference.tolerance,
        reference.lock_count, reference.unlock_count, miss_outcomes.size(), missed_frames);
  endtask

  initial begin
    errors = 0;
    words_checked = 0;
    frames_checked = 0;
    cycle = 0;
    reference = new();
    rst_n = 1'b0;
    soft_word.valid = 1'b0;
    soft_word.soft_bits = '0;
    soft_word.erased = 1'b0;
    cfg.modulation = MOD_QPSK;
    cfg.core_enable = '1;
    cfg.gate_enable = 1'b1;
    cfg.aw_tolerance = 6'd6;
    cfg.lock_count = 4'd3;
    cfg.unlock_count = 4'd4;
    cfg.id_persist = 4'd3;
    cfg.read_margin = 8'd4;
    cfg.lost_frames = 8'd4;
    cfg.rel_threshold = 2'd3;
    cfg.ewma_shift = 3'd3;
    cfg.ber_edge = 8'd8;
    cfg.fault_level = 16'd2048;
    cfg.fault_enter = 8'd4;
    cfg.fault_exit = 8'd8;
    cfg.three_core = 1'b0;
    cfg.resync_request = 1'b0;
    cfg.apply_pending = 1'b0;
    cfg.apply_load = 1'b0;

    if ($test$plusargs("apply")) begin
      for (int index = 0; index < APPLY_RUNS; index++) apply_run(index);
      for (int index = 0; index < MISS_RUNS; index++) miss_run(index);
    end else begin
      for (int index = 0; index < RUNS; index++) run(index);
      for (int index = 0; index < RESET_RUNS; index++) reset_run(index);
      threshold_frames   = 0;
      threshold_accepted = 0;
      for (int index = 0; index < THRESHOLD_RUNS; index++) threshold_run(index);
      if (threshold_accepted != 0) begin
        $display("core ID accepted after %.1f frames on average near the 16QAM threshold",
                 real'(threshold_frames) / threshold_accepted);
      end
      for (int index = 0; index < MISS_RUNS; index++) miss_run(index);
    end

    $display("aligner test: %0d data clocks and %0d frames checked, %0d errors", words_checked,
             frames_checked, errors);
    if (errors != 0 || frames_checked == 0) $fatal(1, "aligner test failed");
    $display("PASS");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
