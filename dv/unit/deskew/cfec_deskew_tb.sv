// Unit testbench of the deskew against a valid-clock model of the read-side rules.
module cfec_deskew_tb;
  import cfec_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int FRAME_4 = OH_CLOCKS + DATA_CLOCKS_4;
  localparam int FRAME_3 = OH_CLOCKS + DATA_CLOCKS_3;
  localparam int MARGIN_MAX = 48;
  localparam int LAG_SLACK = 8;
  localparam int DECISION_CLOCKS = 5;
  localparam int AGE_MAX = 511;
  localparam int FRAME_OFFSET = 1000;  // valid clock of data clock 0 of frame 0 at zero skew

  logic clk;
  logic rst_n;
  logic line_valid;
  int   errors;
  int   cycle;

  cfec_cfg_if cfg ();
  cfec_lane_if lanes[CORES] ();
  cfec_deskew_if deskewed ();

  logic deskew_synced;
  logic skew_overflow;
  logic resync;
  logic [CORES-1:0] id_alarm;
  logic [CORES-1:0][1:0] core_id;
  logic frame_boundary;

  cfec_deskew u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg.unit),
      .lanes         (lanes),
      .out           (deskewed.source),
      .deskew_synced (deskew_synced),
      .skew_overflow (skew_overflow),
      .resync        (resync),
      .id_alarm      (id_alarm),
      .core_id       (core_id),
      .frame_boundary(frame_boundary)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors < 30) $display("ERROR: %s", message);
  endtask

  // LANE CONTENT
  // Soft bits and erasures of a transmitted core, frame and data clock
  function automatic soft_t soft_bit(input int core, input int frame, input int data_clock,
                                     input int bit_index);
    int unsigned hash;
    hash = core * 32'h9E3779B1 ^ frame * 32'h85EBCA77 ^ data_clock * 32'hC2B2AE3D
        ^ bit_index * 32'h27D4EB2F;
    hash ^= hash >> 15;
    hash *= 32'h2C1B3C6D;
    hash ^= hash >> 13;
    return soft_t'(hash);
  endfunction

  function automatic bit erased_clock(input int core, input int frame, input int data_clock);
    return ((core * 7 + frame * 13 + data_clock * 5) % 23) == 0;
  endfunction

  // MISSED ALIGNMENT WORDS
  // A physical lane marks every data clock of a frame whose alignment word its
  // aligner missed. The mixed pattern has frames that every lane missed,
  // frames that some lanes missed and clean ones, and a scenario can force the
  // mark of one lane and frame.
  bit missed_mixed;
  bit missed_forced[int];  // by frame * CORES + lane

  function automatic bit missed_word(input int lane, input int frame);
    int kind;
    if (missed_forced.exists(frame * CORES + lane)) return missed_forced[frame*CORES+lane];
    if (!missed_mixed) return 1'b0;
    kind = ((frame * 7) % 11 + 11) % 11;
    if (kind == 3) return 1'b1;
    if (kind == 6) return lane % 2 == 0;
    if (kind == 9) return lane != ((frame % CORES + CORES) % CORES);
    return 1'b0;
  endfunction

  task automatic force_missed(input int frame, input logic [CORES-1:0] lanes_missing);
    for (int lane = 0; lane < CORES; lane++) missed_forced[frame*CORES+lane] = lanes_missing[lane];
  endtask

  // SCENARIO
  int frame_clocks;
  int data_clocks;
  int skew_limit;
  int margin;
  int lost_limit;
  int gap_percent;
  int count_base;
  int jump_from[CORES];  // first frame whose marker announces one count ahead
  int jump_frames[CORES];

  int skew[CORES];
  int source_core[CORES];  // transmitted core carried by the physical lane
  int reported_id[CORES];
  int id_delay[CORES];  // valid clocks from lock to an accepted ID
  int lock_time[CORES];  // valid clock of the last lock, or -1
  int stop_until[CORES];  // last clock cycle whose word a stopped lane still writes
  bit lane_locked[CORES];
  bit count_known[CORES];  // a right marker check since lock
  int count_delay[CORES];  // valid clocks from lock to the first right check
  int lock_event_time[$];
  int lock_event_lane[$];
  bit lock_event_level[$];
  int lock_event_skew[$];
  int resync_times[$];

  // RUN RECORDS
  // One run is a frame start and the data clocks its lane wrote after it
  class run_t;
    int count;
    int frame;
    int core;
    int lane;
    int write_time;
    int written;
    bit open;
    bit missed;  // mark written with data clock 0
  endclass

  // Frame counts of every start a lane wrote since it locked
  class count_set_t;
    bit counts[int];
  endclass

  run_t newest[CORES];
  run_t previous[CORES];
  count_set_t lock_counts[CORES];

  typedef struct {
    run_t run[CORES];  // null for a substituted logical lane
    bit discontinuity;
    bit three_core;
    bit [1:0] rel_threshold;
    int read_time;
  } read_frame_t;

  read_frame_t expected_frames[$];

  typedef struct {
    bit frame_start;
    bit discontinuity;
    bit frame_missed;
    bit three_core;
    bit [1:0] rel_threshold;
    logic [CORES-1:0] erased;
    logic [CORES-1:0] substituted;
    soft_t [CORES-1:0][CORE_BITS-1:0] soft_bits;
    int cycle;
  } beat_t;

  beat_t observed[$];

  // MODEL STATE
  typedef enum {
    M_HUNT,
    M_WINDOW,
    M_DELAY,
    M_RUN
  } model_state_e;

  model_state_e model_state;
  int model_position;
  int model_read_count;
  int model_target;
  int model_window;
  int model_distance;
  int model_countdown;
  bit model_first;
  int model_lost;
  bit model_pending;
  int model_synced_from;  // first valid clock whose request a synchronized read side takes
  bit decision_open;
  bit decision_rules;
  bit decision_served;
  read_frame_t decision_frame;
  int model_resync_at;  // valid clock at which a decided resync takes effect
  bit model_found;  // a start seen since the last frame boundary
  bit [CORES-1:0] model_overflow_state;
  int model_resyncs;
  int model_overflows;
  bit [CORES-1:0] id_valid_before;
  int id_before[CORES];
  logic [CORES-1:0] enable_before;  // CORE_EN at the valid clock before
  int valid_clock;
  int valid_cycle[int];  // clock cycle of each valid clock of the scenario

  function automatic int age_of(input run_t run, input int now);
    int age;
    age = now - run.write_time;
    return age > AGE_MAX ? AGE_MAX : age;
  endfunction

  // Read-time decision for frame model_read_count at valid clock now
  task automatic decide(input int now);
    bit known[CORES];
    bit servable[CORES];
    bit far[CORES];
    bit early[CORES];
    bit usable[CORES];
    bit mapped[CORES];
    bit alarm[CORES];
    int lead[CORES];
    run_t hit[CORES];
    int logical_source[CORES];
    bit logical_mapped[CORES];
    bit found;
    int smallest;
    int largest;
    bit inside_limit;
    bit rule_late;
    bit rule_lag;
    bit rule_lost;
    bit any_served;
    bit any_enabled;
    bit all_usable;
    bit all_early;
    bit [CORES-1:0] overflow;
    read_frame_t frame;

    // ID map as it stood one valid clock earlier
    for (int lane = 0; lane < CORES; lane++) begin
      alarm[lane] = id_valid_before[lane] && id_before[lane] >= $countones(enable_before);
      for (int other = 0; other < CORES; other++) begin
        if (other != lane && id_valid_before[lane] && id_valid_before[other]
            && id_before[lane] == id_before[other]) begin
          alarm[lane] = 1'b1;
        end
      end
      mapped[lane] = id_valid_before[lane] && !alarm[lane];
      logical_mapped[lane] = 1'b0;
      logical_source[lane] = 0;
    end
    for (int lane = 0; lane < CORES; lane++) begin
      if (mapped[lane]) begin
        logical_mapped[id_before[lane]] = 1'b1;
        logical_source[id_before[lane]] = lane;
      end
    end

    found = 1'b0;
    smallest = 0;
    largest = 0;
    for (int lane = 0; lane < CORES; lane++) begin
      bit enabled_locked;
      enabled_locked = lane_locked[lane] && count_known[lane] && enable_before[lane];
      // Only a lane that wrote the start of the frame just read in its
      // current lock takes part in the spread, the late rule and the overflow
      known[lane] = enabled_locked &&
          lock_counts[lane].counts.exists((model_read_count - 1) & 32'hFFFF);
      hit[lane] = null;
      if (newest[lane] != null && newest[lane].count == model_read_count) hit[lane] = newest[lane];
      else if (previous[lane] != null && previous[lane].count == model_read_count)
        hit[lane] = previous[lane];
      far[lane]  = 1'b1;
      lead[lane] = 0;
      if (newest[lane] != null) begin
        int difference;
        difference = (model_read_count - newest[lane].count) & 32'hFFFF;
        lead[lane] = age_of(newest[lane], now);
        far[lane]  = lead[lane] == AGE_MAX;
        if (difference == 1) lead[lane] -= frame_clocks;
        else if (difference == 32'hFFFF) lead[lane] += frame_clocks;
        else if (difference != 0) far[lane] = 1'b1;
      end
      servable[lane] = enabled_locked && hit[lane] != null &&
          age_of(hit[lane], now) <= margin + skew_limit;
      early[lane] = hit[lane] != null && age_of(hit[lane], now) > margin + LAG_SLACK;
      usable[lane] = servable[lane] && mapped[lane];
      if (known[lane] && !far[lane]) begin
        if (!found || lead[lane] < smallest) smallest = lead[lane];
        if (!found || lead[lane] > largest) largest = lead[lane];
        found = 1'b1;
      end
    end

    // A lane more than a frame away has no lead of this frame
    inside_limit = largest - smallest <= skew_limit;

    rule_late = 1'b0;
    overflow = '0;
    for (int lane = 0; lane < CORES; lane++) begin
      if (known[lane] && !far[lane] && !servable[lane]) begin
        if (inside_limit) rule_late = 1'b1;
        else overflow[lane] = 1'b1;
      end
    end

    any_enabled = 1'b0;
    all_usable  = 1'b1;
    all_early   = 1'b1;
    for (int lane = 0; lane < CORES; lane++) begin
      if (enable_before[lane]) begin
        any_enabled = 1'b1;
        if (!usable[lane]) all_usable = 1'b0;
        if (!early[lane]) all_early = 1'b0;
      end
    end
    rule_lag   = any_enabled && all_usable && all_early;

    any_served = 1'b0;
    for (int logical = 0; logical < CORES; logical++) begin
      frame.run[logical] = null;
      if (logical_mapped[logical] && servable[logical_source[logical]]) begin
        frame.run[logical] = hit[logical_source[logical]];
        any_served = 1'b1;
      end
    end
    // Frames already read without a served lane, zero acting as one
    rule_lost = model_lost >= (lost_limit == 0 ? 1 : lost_limit);

    if (|(overflow & ~model_overflow_state)) model_overflows++;
    model_overflow_state = overflow;

    if ($test$plusargs("trace")) begin
      $display(
          "decide %0d frame %0h: known %p servable %p far %p lead %p late %0b lag %0b lost %0b",
          now, model_read_count, known, servable, far, lead, rule_late, rule_lag, rule_lost);
    end
    frame.read_time = now;
    decision_open   = 1'b1;
    decision_rules  = rule_late || rule_lag || rule_lost;
    decision_served = any_served;
    decision_frame  = frame;
  endtask

  // A request taken up to the decision clock, three valid clocks after the
  // read time, joins the decision. The request driven with a valid clock is
  // taken in the clock of the valid clock before it.
  task automatic close_decision();
    decision_open = 1'b0;
    if (decision_rules || model_pending) begin
      model_resyncs++;
      model_pending = 1'b0;
      model_lost = 0;
      model_resync_at = decision_frame.read_time + DECISION_CLOCKS;
    end else begin
      model_lost = decision_served ? 0 : (model_lost < 255 ? model_lost + 1 : 255);
      decision_frame.discontinuity = model_first;
      decision_frame.three_core = cfg.three_core;
      decision_frame.rel_threshold = cfg.rel_threshold;
      model_first = 1'b0;
      expected_frames.push_back(decision_frame);
    end
  endtask

  // The search for the frame after a resynchronization starts again in every
  // frame boundary clock and takes the first start from that clock on
  task automatic model_search(input bit boundary, input bit any_start, input int first_count,
                              input bit target_started);
    if (boundary) model_found = 1'b0;
    if (!model_found) begin
      if (any_start) begin
        model_found = 1'b1;
        model_target = first_count;
        model_window = 1;
        model_distance = 0;
      end
    end else begin
      model_distance = target_started ? 0 : model_distance + 1;
      model_window++;
    end
  endtask

  // One valid clock of the read side, errors_before the writes of that clock land
  task automatic model_clock(input int now, input bit [CORES-1:0] starting,
                             input int starting_count[CORES]);
    bit any_start;
    bit target_started;
    int first_count;
    any_start = 1'b0;
    target_started = 1'b0;
    first_count = 0;
    for (int lane = CORES - 1; lane >= 0; lane--) begin
      if (starting[lane]) begin
        any_start   = 1'b1;
        first_count = starting_count[lane];
        if (starting_count[lane] == model_target) target_started = 1'b1;
      end
    end

    if (decision_open && now == decision_frame.read_time + DECISION_CLOCKS - 1) close_decision();

    // The search of a resynchronization covers the starts from its boundary on
    if (model_state == M_RUN && model_resync_at == now) begin
      model_state = model_found ? M_WINDOW : M_HUNT;
      model_resync_at = -1;
    end

    case (model_state)
      M_HUNT: begin
        model_position = model_position >= frame_clocks - 1 ? 0 : model_position + 1;
        if (any_start) begin
          model_state = M_WINDOW;
          model_target = first_count;
          model_window = 1;
          model_distance = 0;
        end
      end
      M_WINDOW: begin
        model_position = model_position >= frame_clocks - 1 ? 0 : model_position + 1;
        model_distance = target_started ? 0 : model_distance + 1;
        if (model_window >= skew_limit) begin
          model_state = M_DELAY;
          model_countdown = frame_clocks + margin - model_distance;
        end
        model_window++;
      end
      M_DELAY: begin
        if (model_countdown == 2) begin
          model_state = M_RUN;
          model_position = -1;
          model_read_count = (model_target + 1) & 32'hFFFF;
          model_first = 1'b1;
          model_synced_from = now + 2;
          model_search(1'b1, any_start, first_count, target_started);
        end else begin
          model_countdown--;
        end
      end
      default: begin
        if (model_position == 0) begin
          decide(now);
          model_read_count = (model_read_count + 1) & 32'hFFFF;
        end
        model_search(model_position == frame_clocks - 1, any_start, first_count, target_started);
      end
    endcase
  endtask

  // RUN stepping, after the read side of the clock
  task automatic model_advance_position();
    if (model_state == M_RUN) begin
      model_position = model_position == frame_clocks - 1 ? 0 : model_position + 1;
    end
  endtask

  // LANE DRIVER
  // A marker of a jump frame passes its check with the count one ahead
  function automatic int announced_count(input int lane, input int frame);
    int jump;
    jump = frame >= jump_from[lane] && frame < jump_from[lane] + jump_frames[lane] ? 1 : 0;
    return (frame + count_base + jump) & 32'hFFFF;
  endfunction

  task automatic apply_lock_events();
    while (lock_event_time.size() > 0 && lock_event_time[0] <= valid_clock) begin
      int lane;
      lane = lock_event_lane.pop_front();
      void'(lock_event_time.pop_front());
      lane_locked[lane] = lock_event_level.pop_front();
      skew[lane] = lock_event_skew.pop_front();
      count_known[lane] = 1'b0;
      if (lane_locked[lane]) lock_time[lane] = valid_clock;
    end
  endtask

  task automatic drive_valid_clock();
    bit [CORES-1:0] starting;
    int starting_count[CORES];
    bit [CORES-1:0] writing;

    valid_cycle[valid_clock] = cycle;
    apply_lock_events();
    if (resync_times.size() > 0 && resync_times[0] == valid_clock) begin
      void'(resync_times.pop_front());
      cfg.resync_request = 1'b1;
      if (model_state == M_RUN && model_resync_at < 0 && valid_clock >= model_synced_from) begin
        model_pending = 1'b1;
      end
    end else begin
      cfg.resync_request = 1'b0;
    end

    for (int lane = 0; lane < CORES; lane++) begin
      int offset;
      int frame;
      int position;
      bit emit;
      bit enabled;
      enabled = cfg.core_enable[lane] || cycle <= stop_until[lane];
      offset = valid_clock - FRAME_OFFSET - skew[lane];
      frame = offset >= 0 ? offset / frame_clocks : -((-offset + frame_clocks - 1) / frame_clocks);
      position = offset - frame * frame_clocks;
      emit = lane_locked[lane] && position < data_clocks
          && valid_clock - position >= lock_time[lane];
      if (emit && position == 0 && valid_clock - lock_time[lane] >= count_delay[lane]) begin
        count_known[lane] = 1'b1;
      end
      starting[lane] = emit && position == 0 && enabled && count_known[lane];
      starting_count[lane] = announced_count(lane, frame);
      writing[lane] = emit && enabled && count_known[lane];
      lanes_valid[lane] = emit;
      lanes_start[lane] = emit && position == 0;
      lanes_count[lane] = 16'(announced_count(lane, frame));
      lanes_erased[lane] = emit && erased_clock(source_core[lane], frame, position);
      // Outside a data clock the mark is junk
      lanes_missed[lane] = emit ? missed_word(lane, frame) : 1'((valid_clock + lane) % 3 == 0);
      for (int bit_index = 0; bit_index < CORE_BITS; bit_index++) begin
        lanes_soft[lane][bit_index] = emit ?
            soft_bit(source_core[lane], frame, position, bit_index) : 'x;
      end
      lanes_locked[lane] = lane_locked[lane];
      lanes_count_valid[lane] = lane_locked[lane] && count_known[lane];
      lanes_id_valid[lane] = lane_locked[lane] && valid_clock - lock_time[lane] >= id_delay[lane];
      lanes_id[lane] = 2'(reported_id[lane]);
      frame_of_write[lane] = frame;
    end

    model_clock(valid_clock, starting, starting_count);
    model_advance_position();

    // Writes of this clock, then the map the next clock will see
    for (int lane = 0; lane < CORES; lane++) begin
      bit locked_enabled;
      locked_enabled = lane_locked[lane] && count_known[lane]
          && (cfg.core_enable[lane] || cycle <= stop_until[lane]);
      if (starting[lane]) begin
        run_t run;
        run = new();
        run.count = starting_count[lane];
        run.frame = frame_of_write[lane];
        run.core = source_core[lane];
        run.lane = lane;
        run.write_time = valid_clock;
        run.written = 1;
        run.open = 1'b1;
        run.missed = lanes_missed[lane];
        if (newest[lane] != null) newest[lane].open = 1'b0;
        previous[lane] = newest[lane];
        newest[lane] = run;
        lock_counts[lane].counts[run.count] = 1'b1;
      end else if (writing[lane] && newest[lane] != null && newest[lane].open) begin
        newest[lane].written++;
      end
      if (!locked_enabled) begin
        if (newest[lane] != null) newest[lane].open = 1'b0;
        newest[lane]   = null;
        previous[lane] = null;
        lock_counts[lane].counts.delete();
      end
      id_valid_before[lane] = lanes_id_valid[lane] && locked_enabled && cfg.core_enable[lane];
      id_before[lane] = reported_id[lane];
    end
    enable_before = cfg.core_enable;
  endtask

  logic [CORES-1:0] lanes_valid;
  logic [CORES-1:0] lanes_start;
  logic [CORES-1:0][15:0] lanes_count;
  logic [CORES-1:0] lanes_erased;
  logic [CORES-1:0] lanes_missed;
  soft_t [CORES-1:0][CORE_BITS-1:0] lanes_soft;
  logic [CORES-1:0] lanes_locked;
  logic [CORES-1:0] lanes_count_valid;
  logic [CORES-1:0] lanes_id_valid;
  logic [CORES-1:0][1:0] lanes_id;
  int frame_of_write[CORES];

  for (genvar lane = 0; lane < CORES; lane++) begin : g_lane_drive
    assign lanes[lane].valid = lanes_valid[lane] && line_valid;
    assign lanes[lane].soft_bits = lanes_soft[lane];
    assign lanes[lane].erased = lanes_erased[lane];
    assign lanes[lane].missed = lanes_missed[lane];
    assign lanes[lane].frame_start = lanes_start[lane];
    assign lanes[lane].frame_count = lanes_count[lane];
    assign lanes[lane].locked = lanes_locked[lane];
    assign lanes[lane].count_valid = lanes_count_valid[lane];
    assign lanes[lane].core_id = lanes_id[lane];
    assign lanes[lane].core_id_valid = lanes_id_valid[lane];
    assign lanes[lane].lock_lost = 1'b0;
    assign lanes[lane].line_valid = line_valid;
  end

  // MONITOR
  // A resynchronization reaches the interleaver once the frame just read is
  // out whole, and nothing follows it but the first frame after the gap.
  int dut_resyncs;
  int dut_overflows;
  int dut_reports;
  int frame_beats;
  bit reported;

  always @(negedge clk) begin
    if (rst_n) begin
      if (resync) dut_resyncs++;
      if (skew_overflow) dut_overflows++;
      if (deskewed.valid) begin
        frame_beats = deskewed.frame_start ? 1 : frame_beats + 1;
        if (reported && !(deskewed.frame_start && deskewed.discontinuity)) begin
          fail("data clock after a resynchronization report");
        end
        reported = 1'b0;
      end
      if (deskewed.resync) begin
        dut_reports++;
        reported = 1'b1;
        if (frame_beats != 0 && frame_beats != data_clocks) begin
          fail($sformatf("resynchronization reported after %0d data clocks of a frame", frame_beats
               ));
        end
      end
      if (deskewed.valid) begin
        beat_t beat;
        beat.frame_start = deskewed.frame_start;
        beat.discontinuity = deskewed.discontinuity;
        beat.frame_missed = deskewed.frame_missed;
        beat.three_core = deskewed.three_core;
        beat.rel_threshold = deskewed.rel_threshold;
        beat.erased = deskewed.erased;
        beat.substituted = deskewed.substituted;
        beat.soft_bits = deskewed.soft_bits;
        beat.cycle = cycle;
        observed.push_back(beat);
      end
    end
  end

  // COMPARISON
  int latency;
  int frames_checked;
  int beats_checked;
  int missed_frames;  // of the scenario, every serving lane missed
  int kept_frames;  // of the scenario, some serving lanes missed and some matched
  int missed_total;
  int kept_total;
  int missed_cut;  // of the scenario, missed frames that a serving lane left early

  // Judged on data clock 0, where every lane of the frame serves
  function automatic int missed_lanes(input read_frame_t frame, output int serving);
    int missing;
    missing = 0;
    serving = 0;
    for (int logical = 0; logical < CORES; logical++) begin
      if (frame.run[logical] != null) begin
        serving++;
        if (frame.run[logical].missed) missing++;
      end
    end
    return missing;
  endfunction

  task automatic compare_all(input bit fixed_timing);
    int frame_number;
    frame_number = 0;
    missed_frames = 0;
    kept_frames = 0;
    missed_cut = 0;
    foreach (expected_frames[index]) begin
      read_frame_t frame;
      int serving;
      int missing;
      bit frame_missed;
      frame   = expected_frames[index];
      missing = missed_lanes(frame, serving);
      if ($test$plusargs("trace")) begin
        $display("read %0d: %0d of %0d serving lanes missed", frame.read_time, missing, serving);
      end
      frame_missed = serving > 0 && missing == serving;
      if (frame_missed) missed_frames++;
      else if (missing > 0) kept_frames++;
      for (int logical = 0; logical < CORES; logical++) begin
        if (frame_missed && frame.run[logical] != null && frame.run[logical].written < data_clocks
            && index != expected_frames.size() - 1) begin
          missed_cut++;
          break;
        end
      end
      for (int data_clock = 0; data_clock < data_clocks; data_clock++) begin
        beat_t beat;
        if (observed.size() == 0) begin
          // A frame cut short by the end of the scenario
          if (index == expected_frames.size() - 1) break;
          fail($sformatf(
               "frame %0d read at %0d: output ends at data clock %0d",
               frame_number,
               frame.read_time,
               data_clock
               ));
          return;
        end
        beat = observed.pop_front();
        beats_checked++;
        if (beat.frame_start != (data_clock == 0)
            || beat.discontinuity != (data_clock == 0 && frame.discontinuity)
            || beat.frame_missed != (data_clock == 0 && frame_missed)
            || beat.three_core != frame.three_core
            || beat.rel_threshold != frame.rel_threshold) begin
          fail($sformatf(
               "frame %0d data clock %0d: start %0b disc %0b missed %0b three %0b threshold %0d",
               frame_number,
               data_clock,
               beat.frame_start,
               beat.discontinuity,
               beat.frame_missed,
               beat.three_core,
               beat.rel_threshold
               ));
        end
        // The reads run on valid clocks and the output registers on every
        // clock, so the latency counts valid clocks up to the first read and
        // clocks after it. A frame read just before the line stops leaves
        // in the idle clocks that follow.
        if (data_clock == 0 && fixed_timing) begin
          int frame_latency;
          frame_latency = DECISION_CLOCKS + beat.cycle
              - valid_cycle[frame.read_time + DECISION_CLOCKS];
          if (latency < 0) latency = frame_latency;
          else if (frame_latency != latency) begin
            fail($sformatf(
                 "frame %0d: latency %0d after its read time, earlier %0d",
                 frame_number,
                 frame_latency,
                 latency
                 ));
          end
        end
        for (int logical = 0; logical < CORES; logical++) begin
          run_t run;
          bit served;
          soft_t [CORE_BITS-1:0] want;
          bit want_erased;
          run = frame.run[logical];
          served = run != null && data_clock < run.written;
          want = '0;
          want_erased = 1'b0;
          if (served && frame_missed) begin
            want_erased = 1'b1;
          end else if (served) begin
            for (int bit_index = 0; bit_index < CORE_BITS; bit_index++) begin
              want[bit_index] = soft_bit(run.core, run.frame, data_clock, bit_index);
            end
            want_erased = erased_clock(run.core, run.frame, data_clock);
          end
          if (beat.substituted[logical] != !served || beat.erased[logical] != want_erased
              || beat.soft_bits[logical] !== want) begin
            fail($sformatf(
                 "frame %0d (read %0d) data clock %0d lane %0d: substituted %0b erased %0b, expected served %0b from lane %0d",
                 frame_number,
                 frame.read_time,
                 data_clock,
                 logical,
                 beat.substituted[logical],
                 beat.erased[logical],
                 served,
                 run == null ? -1 : run.lane
                 ));
          end
        end
      end
      frame_number++;
      frames_checked++;
    end
    missed_total += missed_frames;
    kept_total += kept_frames;
    if (observed.size() != 0)
      fail($sformatf("%0d output clocks beyond the model", observed.size()));
    if (dut_resyncs != model_resyncs || dut_reports != model_resyncs) begin
      fail($sformatf(
           "%0d resynchronizations and %0d reports, model %0d",
           dut_resyncs,
           dut_reports,
           model_resyncs
           ));
    end
    if (dut_overflows != model_overflows) begin
      fail($sformatf("%0d skew overflows, model %0d", dut_overflows, model_overflows));
    end
    for (int lane = 0; lane < CORES; lane++) begin
      bit alarm;
      alarm = id_valid_before[lane] && id_before[lane] >= $countones(cfg.core_enable);
      for (int other = 0; other < CORES; other++) begin
        if (other != lane && id_valid_before[lane] && id_valid_before[other]
            && id_before[lane] == id_before[other]) begin
          alarm = 1'b1;
        end
      end
      if (id_alarm[lane] != alarm) fail($sformatf("lane %0d ID alarm %0b", lane, id_alarm[lane]));
      if (id_valid_before[lane] && int'(core_id[lane]) != id_before[lane]) begin
        fail($sformatf("lane %0d core ID %0d, expected %0d", lane, core_id[lane], id_before[lane]));
      end
    end
    if (deskew_synced != (model_state == M_RUN)) begin
      fail($sformatf("synced %0b, model state %s", deskew_synced, model_state.name()));
    end
  endtask

  // SCENARIOS
  int scenarios_started = 0;

  task automatic start_scenario(input modulation_e modulation, input logic [CORES-1:0] enable,
                                input int read_margin, input int lost, input int gaps);
    rst_n = 1'b0;
    line_valid = 1'b0;
    lanes_valid = '0;
    lanes_locked = '0;
    lanes_count_valid = '0;
    lanes_id_valid = '0;
    cfg.modulation = modulation;
    cfg.core_enable = enable;
    cfg.three_core = $countones(enable) == 3;
    // A drawn threshold moves the random stream of every later scenario, so
    // it is drawn only with +random_threshold and cycles otherwise.
    cfg.rel_threshold = $test$plusargs("random_threshold") ? 2'($urandom_range(3))
        : 2'(scenarios_started % 4);
    scenarios_started++;
    cfg.read_margin = 8'(read_margin);
    cfg.lost_frames = 8'(lost);
    cfg.resync_request = 1'b0;
    frame_clocks = cfg.three_core ? FRAME_3 : FRAME_4;
    data_clocks = cfg.three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4;
    skew_limit = modulation == MOD_16QAM ? 64 : 32;
    margin = read_margin > MARGIN_MAX ? MARGIN_MAX : (read_margin == 0 ? 1 : read_margin);
    lost_limit = lost;
    gap_percent = gaps;
    count_base = $urandom_range(32'hFFFF);
    for (int lane = 0; lane < CORES; lane++) begin
      skew[lane] = 0;
      source_core[lane] = lane;
      reported_id[lane] = lane;
      id_delay[lane] = 0;
      lock_time[lane] = -1;
      lane_locked[lane] = 1'b0;
      count_known[lane] = 1'b0;
      count_delay[lane] = 0;
      newest[lane] = null;
      previous[lane] = null;
      lock_counts[lane] = new();
      jump_from[lane] = 0;
      jump_frames[lane] = 0;
      id_valid_before[lane] = 1'b0;
      id_before[lane] = 0;
      stop_until[lane] = -1;
    end
    missed_mixed = 1'b1;
    missed_forced.delete();
    enable_before = enable;
    lock_event_time.delete();
    lock_event_lane.delete();
    lock_event_level.delete();
    lock_event_skew.delete();
    resync_times.delete();
    expected_frames.delete();
    observed.delete();
    model_state = M_HUNT;
    model_position = 0;
    model_read_count = 0;
    model_target = 0;
    model_window = 0;
    model_distance = 0;
    model_countdown = 0;
    model_first = 1'b0;
    model_lost = 0;
    model_pending = 1'b0;
    model_synced_from = 0;
    decision_open = 1'b0;
    model_resync_at = -1;
    model_found = 1'b0;
    model_overflow_state = '0;
    model_resyncs = 0;
    model_overflows = 0;
    dut_resyncs = 0;
    dut_overflows = 0;
    dut_reports = 0;
    frame_beats = 0;
    reported = 1'b0;
    valid_clock = 0;
    valid_cycle.delete();
    latency = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Lock event; the skew takes effect with it
  task automatic at(input int time_value, input int lane, input bit level, input int new_skew);
    int index;
    index = 0;
    while (index < lock_event_time.size() && lock_event_time[index] <= time_value) index++;
    lock_event_time.insert(index, time_value);
    lock_event_lane.insert(index, lane);
    lock_event_level.insert(index, level);
    lock_event_skew.insert(index, new_skew);
  endtask

  task automatic run_clocks(input int valid_clocks);
    int target;
    target = valid_clock + valid_clocks;
    while (valid_clock < target) begin
      if ($urandom_range(99) < gap_percent) begin
        line_valid = 1'b0;
        cfg.resync_request = 1'b0;
      end else begin
        line_valid = 1'b1;
        valid_clock++;
        drive_valid_clock();
      end
      @(negedge clk);
    end
    line_valid = 1'b0;
    cfg.resync_request = 1'b0;
    repeat (12) @(negedge clk);
  endtask

  // A directed scenario names the least number of missed frames and of frames
  // with a missed lane kept that its reference must read
  task automatic finish_scenario(input string name, input bit fixed_timing,
                                 input int least_missed = 0, input int least_kept = 0);
    int errors_before;
    errors_before = errors;
    compare_all(fixed_timing);
    if (missed_frames < least_missed || kept_frames < least_kept) begin
      fail($sformatf(
           "%s: %0d missed frames and %0d with a missed lane kept, expected at least %0d and %0d",
           name,
           missed_frames,
           kept_frames,
           least_missed,
           least_kept
           ));
    end
    $display(
        "%s %s: %0d frames, %0d resyncs, %0d overflows, %0d missed, %0d with a missed lane kept",
        errors == errors_before ? "ok  " : "FAIL", name, expected_frames.size(), model_resyncs,
        model_overflows, missed_frames, kept_frames);
  endtask

  // COUNTS AFTER A GAP
  // A resynchronization loses only the frame that decided it, so the first
  // frame after every gap is two counts above the last frame read before it
  task automatic check_gaps(input int first_count, input int gaps, input int resyncs);
    int seen;
    seen = 0;
    foreach (expected_frames[index]) begin
      run_t run;
      int   want;
      run = expected_frames[index].run[0];
      if (index == 0) begin
        want = first_count & 32'hFFFF;
      end else if (expected_frames[index].discontinuity) begin
        seen++;
        want = expected_frames[index-1].run[0] == null ? -1
            : (expected_frames[index-1].run[0].count + 2) & 32'hFFFF;
      end else begin
        continue;
      end
      if (run == null || run.count != want) begin
        fail($sformatf(
             "frame %0d after a gap holds count %0h, expected %0h",
             index,
             run == null ? -1 : run.count,
             want
             ));
      end
    end
    if (seen != gaps || model_resyncs != resyncs) begin
      fail($sformatf(
           "%0d gaps after a read and %0d resyncs, expected %0d and %0d",
           seen,
           model_resyncs,
           gaps,
           resyncs
           ));
    end
  endtask

  // CORE STOPPED AT A BOUNDARY
  // The apply loads in the clock after the valid clock that ends a frame.
  // The lane still writes the words that entered the sample ports up to the
  // load, which reach it in the 8 clocks after the boundary word, and the
  // frame read next is decided with the lanes as they stood at the boundary.
  task automatic stop_at_boundary(input int after, input int lane, input int idle_clocks);
    int boundary_cycle;
    line_valid = 1'b1;
    do begin
      valid_clock++;
      drive_valid_clock();
      boundary_cycle = cycle;
      @(negedge clk);
    end while (valid_clock < after || model_state != M_RUN || model_position != 0);
    stop_until[lane] = boundary_cycle + 8;

    for (int clock = 0; clock < idle_clocks || clock < 2; clock++) begin
      if (clock == 1) cfg.core_enable[lane] = 1'b0;
      if (clock < idle_clocks) begin
        line_valid = 1'b0;
      end else begin
        line_valid = 1'b1;
        valid_clock++;
        drive_valid_clock();
      end
      @(negedge clk);
    end
  endtask

  // CORE-COUNT APPLY BEFORE SYNCHRONIZATION
  // The change to three cores lands while the read side waits to synchronize.
  // Every aligner goes back to hunt, and its lane drops its ID 8 clocks after
  // the change. Until then lane 3 still holds ID 3, which no boundary of the
  // read side may turn into an alarm.
  task automatic count_change_run(input int change_clock, input int end_clock,
                                  output int synced_clock);
    synced_clock = -1;
    while (valid_clock < end_clock) begin
      line_valid = 1'b1;
      valid_clock++;
      if (valid_clock == change_clock) begin
        cfg.core_enable = 4'b1011;
        cfg.three_core  = 1'b1;
        for (int lane = 0; lane < CORES; lane++) at(change_clock + 8, lane, 1'b0, skew[lane]);
      end
      drive_valid_clock();
      @(negedge clk);
      if (deskew_synced && synced_clock < 0) synced_clock = valid_clock;
      if (|id_alarm)
        fail($sformatf(
             "ID alarm %b at valid clock %0d, change at %0d", id_alarm, valid_clock, change_clock));
    end
    line_valid = 1'b0;
    repeat (12) @(negedge clk);
    observed.delete();
    expected_frames.delete();
  endtask

  task automatic count_change_scenarios();
    int synced_clock;
    int unused;
    int errors_before;
    int latency_before;
    errors_before  = errors;
    latency_before = latency;
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    skew = '{0, 5, 9, 20};
    lock_all(FRAME_OFFSET - 300, 0);
    count_change_run(-1, FRAME_OFFSET + 2 * FRAME_4, synced_clock);
    if (synced_clock < 0) fail("no synchronization before the core-count change");
    for (int lead = 0; lead < 12; lead++) begin
      start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
      skew = '{0, 5, 9, 20};
      lock_all(FRAME_OFFSET - 300, 0);
      count_change_run(synced_clock - lead, synced_clock + 40, unused);
    end
    $display("%s core-count change before synchronization: %0d leads",
             errors == errors_before ? "ok  " : "FAIL", 12);
    latency = latency_before;
  endtask

  // Locks every enabled lane at its own time, with one skew
  task automatic lock_all(input int first_time, input int spread);
    for (int lane = 0; lane < CORES; lane++) begin
      at(first_time + $urandom_range(spread), lane, 1'b1, skew[lane]);
    end
  endtask


  initial begin
    errors = 0;
    cycle = 0;
    frames_checked = 0;
    beats_checked = 0;

    // Zero skew, all lanes lock together
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    lock_all(FRAME_OFFSET - 300, 0);
    run_clocks(FRAME_OFFSET + 20 * FRAME_4);
    finish_scenario("zero skew", 1'b1);

    // Random skews within the limit, random lock order, both modulations
    for (int trial = 0; trial < 6; trial++) begin
      modulation_e modulation;
      modulation = trial % 2 ? MOD_16QAM : MOD_QPSK;
      start_scenario(modulation, 4'b1111, $urandom_range(12), 4, 0);
      for (int lane = 0; lane < CORES; lane++) skew[lane] = $urandom_range(skew_limit);
      lock_all(FRAME_OFFSET - 200, 3 * FRAME_4);
      run_clocks(FRAME_OFFSET + 24 * FRAME_4);
      finish_scenario($sformatf("skews within the limit, trial %0d", trial), 1'b1);
    end

    // Skews beyond the limit
    for (int trial = 0; trial < 4; trial++) begin
      start_scenario(trial % 2 ? MOD_16QAM : MOD_QPSK, 4'b1111, 4, 4, 0);
      for (int lane = 0; lane < CORES; lane++) skew[lane] = $urandom_range(skew_limit);
      skew[trial] = skew_limit + 5 + $urandom_range(30);
      lock_all(FRAME_OFFSET - 200, 2 * FRAME_4);
      run_clocks(FRAME_OFFSET + 20 * FRAME_4);
      finish_scenario($sformatf("one lane beyond the limit, trial %0d", trial), 1'b1);
    end

    // Lagging lane locks a frame late at the limit
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    skew = '{0, 3, 7, 32};
    at(FRAME_OFFSET - 100, 0, 1'b1, 0);
    at(FRAME_OFFSET - 100, 1, 1'b1, 3);
    at(FRAME_OFFSET - 100, 2, 1'b1, 7);
    at(FRAME_OFFSET + 2 * FRAME_4, 3, 1'b1, 32);
    run_clocks(FRAME_OFFSET + 16 * FRAME_4);
    finish_scenario("late lock at the limit", 1'b1);

    // Slip of the latest lane at the limit, rejoin at the old skew, then at an earlier one
    start_scenario(MOD_16QAM, 4'b1111, 6, 4, 0);
    skew = '{64, 10, 0, 30};
    lock_all(FRAME_OFFSET - 100, 0);
    at(FRAME_OFFSET + 6 * FRAME_4 + 40, 0, 1'b0, 64);
    at(FRAME_OFFSET + 9 * FRAME_4 + 17, 0, 1'b1, 64);
    at(FRAME_OFFSET + 14 * FRAME_4 + 60, 0, 1'b0, 64);
    at(FRAME_OFFSET + 16 * FRAME_4 + 3, 0, 1'b1, 20);
    run_clocks(FRAME_OFFSET + 24 * FRAME_4);
    finish_scenario("slip and rejoin", 1'b1);

    // Swapped cores, then a duplicate ID
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    source_core = '{2, 0, 3, 1};
    reported_id = '{2, 0, 3, 1};
    id_delay = '{30, 200, 10, 400};
    count_delay = '{0, 2 * FRAME_4, 0, 40};
    skew = '{5, 0, 12, 20};
    lock_all(FRAME_OFFSET - 100, 50);
    run_clocks(FRAME_OFFSET + 12 * FRAME_4);
    reported_id[2] = 0;
    run_clocks(6 * FRAME_4);
    reported_id[2] = 3;
    run_clocks(6 * FRAME_4);
    finish_scenario("swapped and duplicate IDs", 1'b1);

    // A lane whose ID is not accepted yet repeats another lane's ID
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    reported_id = '{0, 1, 2, 0};
    id_delay = '{0, 0, 0, 100_000};
    skew = '{1, 2, 3, 4};
    lock_all(FRAME_OFFSET - 100, 0);
    run_clocks(FRAME_OFFSET + 8 * FRAME_4);
    finish_scenario("ID not yet accepted", 1'b1);

    // All lanes lost, then relock at other skews
    start_scenario(MOD_QPSK, 4'b1111, 4, 3, 0);
    skew = '{0, 8, 16, 24};
    lock_all(FRAME_OFFSET - 100, 0);
    for (int lane = 0; lane < CORES; lane++) begin
      at(FRAME_OFFSET + 5 * FRAME_4 + 11 * lane, lane, 1'b0, 0);
      at(FRAME_OFFSET + 14 * FRAME_4 + 50, lane, 1'b1, 20 - 5 * lane);
    end
    run_clocks(FRAME_OFFSET + 24 * FRAME_4);
    finish_scenario("all lanes lost", 1'b1);

    // Software resynchronization requests
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    skew = '{3, 1, 4, 1};
    lock_all(FRAME_OFFSET - 100, 0);
    resync_times = '{FRAME_OFFSET + 6 * FRAME_4 + 40, FRAME_OFFSET + 12 * FRAME_4 + 50};
    run_clocks(FRAME_OFFSET + 20 * FRAME_4);
    finish_scenario("resync requests", 1'b1);

    // READ_MARGIN 1 at zero skew puts every frame start in the boundary
    // clock. Software resynchronizes at the first frame after synchronizing
    // and again in mid-traffic.
    start_scenario(MOD_QPSK, 4'b1111, 1, 4, 0);
    lock_all(FRAME_OFFSET - 50, 0);
    resync_times = '{FRAME_OFFSET + FRAME_4 + 2, FRAME_OFFSET + 6 * FRAME_4 + 40};
    run_clocks(FRAME_OFFSET + 14 * FRAME_4);
    check_gaps(count_base + 2, 1, 2);
    finish_scenario("resync with starts in the boundary clock", 1'b1);

    // One lane's markers announce one count ahead for three frames. It takes
    // no part in the decision whose frame just read it never started, so its
    // overflow ends there and counts again at the next frame.
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    skew = '{0, 1, 2, 3};
    lock_all(FRAME_OFFSET - 100, 0);
    jump_from[1]   = 6;
    jump_frames[1] = 3;
    run_clocks(FRAME_OFFSET + 14 * FRAME_4);
    if (model_overflows != 2 || model_resyncs != 0) begin
      fail($sformatf(
           "count jump: %0d overflows and %0d resyncs, expected 2 and 0",
           model_overflows,
           model_resyncs
           ));
    end
    finish_scenario("marker counts one ahead", 1'b1);

    // The latest lane relocks much earlier, so the lag rule restores latency
    start_scenario(MOD_16QAM, 4'b1111, 4, 4, 0);
    skew = '{60, 40, 35, 50};
    lock_all(FRAME_OFFSET - 100, 0);
    at(FRAME_OFFSET + 5 * FRAME_4 + 30, 0, 1'b0, 60);
    at(FRAME_OFFSET + 7 * FRAME_4 + 30, 0, 1'b1, 38);
    run_clocks(FRAME_OFFSET + 16 * FRAME_4);
    finish_scenario("latency-bound resync", 1'b1);

    // Three cores, physical core 2 disabled
    start_scenario(MOD_QPSK, 4'b1011, 4, 4, 0);
    source_core = '{1, 2, 3, 0};
    reported_id = '{1, 2, 3, 0};
    skew = '{9, 0, 0, 25};
    lock_all(FRAME_OFFSET - 100, FRAME_3);
    run_clocks(FRAME_OFFSET + 16 * FRAME_3);
    finish_scenario("three cores", 1'b1);

    // Gaps in the line, random skews and a slip
    for (int trial = 0; trial < 3; trial++) begin
      start_scenario(trial == 1 ? MOD_16QAM : MOD_QPSK, 4'b1111, $urandom_range(8), 4, 20);
      for (int lane = 0; lane < CORES; lane++) skew[lane] = $urandom_range(skew_limit);
      lock_all(FRAME_OFFSET - 200, FRAME_4);
      at(FRAME_OFFSET + 8 * FRAME_4 + 7, 1, 1'b0, skew[1]);
      at(FRAME_OFFSET + 11 * FRAME_4 + 7, 1, 1'b1, $urandom_range(skew_limit));
      run_clocks(FRAME_OFFSET + 20 * FRAME_4);
      finish_scenario($sformatf("line gaps, trial %0d", trial), 1'b0);
    end

    // Reset in mid-traffic, then a clean run
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    skew = '{2, 9, 4, 0};
    lock_all(FRAME_OFFSET - 100, 0);
    run_clocks(FRAME_OFFSET + 5 * FRAME_4 + 33);
    observed.delete();
    expected_frames.delete();
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    skew = '{2, 9, 4, 0};
    lock_all(FRAME_OFFSET - 100, 0);
    run_clocks(FRAME_OFFSET + 10 * FRAME_4);
    finish_scenario("after a reset in traffic", 1'b1);

    count_change_scenarios();

    // A core stopped by an apply at a frame boundary, with idle clocks
    // between the boundary and the read time. Nine idle clocks let the
    // stopped lane's own enable fall before the read time.
    for (int trial = 0; trial < 4; trial++) begin
      int idle;
      idle = trial < 3 ? trial : 9;
      start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
      source_core = '{3, 1, 2, 0};
      reported_id = '{3, 1, 2, 0};
      skew = '{0, 5, 9, 20};
      lock_all(FRAME_OFFSET - 100, 0);
      stop_at_boundary(FRAME_OFFSET + 6 * FRAME_4, 0, idle);
      run_clocks(6 * FRAME_4 + FRAME_4 / 2);
      finish_scenario($sformatf("core stopped at a boundary, %0d idle clocks", idle), 1'b1);
    end

    // MISSED ALIGNMENT WORDS
    // Every serving lane misses the word of frames 4, 7, 8 and 11, with
    // a pair in a row
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    missed_mixed = 1'b0;
    skew = '{3, 0, 17, 8};
    lock_all(FRAME_OFFSET - 100, 0);
    force_missed(4, 4'b1111);
    force_missed(7, 4'b1111);
    force_missed(8, 4'b1111);
    force_missed(11, 4'b1111);
    run_clocks(FRAME_OFFSET + 14 * FRAME_4);
    finish_scenario("every serving lane missed, four cores", 1'b1, 4, 0);

    // Three cores, with the disabled lane carrying the opposite mark
    start_scenario(MOD_16QAM, 4'b1011, 6, 4, 0);
    missed_mixed = 1'b0;
    source_core = '{1, 2, 3, 0};
    reported_id = '{1, 2, 3, 0};
    skew = '{40, 0, 0, 12};
    lock_all(FRAME_OFFSET - 100, 0);
    force_missed(4, 4'b1011);
    force_missed(5, 4'b0100);
    force_missed(8, 4'b1111);
    force_missed(9, 4'b1011);
    force_missed(12, 4'b0011);
    run_clocks(FRAME_OFFSET + 15 * FRAME_3);
    finish_scenario("every serving lane missed, three cores", 1'b1, 3, 1);

    // Some lanes missed and the others matched, so the frames leave as written
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    missed_mixed = 1'b0;
    source_core = '{2, 0, 3, 1};
    reported_id = '{2, 0, 3, 1};
    skew = '{5, 0, 12, 20};
    lock_all(FRAME_OFFSET - 100, 0);
    force_missed(4, 4'b0111);
    force_missed(5, 4'b1000);
    force_missed(6, 4'b0110);
    force_missed(9, 4'b1110);
    force_missed(10, 4'b1111);
    run_clocks(FRAME_OFFSET + 13 * FRAME_4);
    finish_scenario("some serving lanes missed", 1'b1, 1, 4);

    // The only lane that matched has no accepted ID, so every serving lane
    // missed. Frame 9 keeps a matched lane that serves.
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    missed_mixed = 1'b0;
    id_delay = '{0, 0, 0, 100_000};
    skew = '{1, 2, 3, 4};
    lock_all(FRAME_OFFSET - 100, 0);
    force_missed(5, 4'b0111);
    force_missed(8, 4'b0111);
    force_missed(9, 4'b0011);
    run_clocks(FRAME_OFFSET + 12 * FRAME_4);
    finish_scenario("only matched lane unmapped", 1'b1, 2, 1);

    // The only lane that matched is beyond the skew limit and substituted.
    // The lanes lock just before frame start -1 of lane 0 and after frame
    // start -2 of lane 3, so the read side synchronizes on lanes 0 to 2.
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    missed_mixed = 1'b0;
    skew = '{0, 5, 9, 52};
    lock_all(FRAME_OFFSET - FRAME_4 - 4, 0);
    force_missed(6, 4'b0111);
    force_missed(9, 4'b0111);
    force_missed(10, 4'b0011);
    run_clocks(FRAME_OFFSET + 13 * FRAME_4);
    finish_scenario("only matched lane beyond the limit", 1'b1, 2, 1);

    // Lane 2 unlocks at data clock 40 of missed frame 6, which stays erased
    // to its end. In frame 11 the only matched lane unlocks inside the frame,
    // which is read as written.
    start_scenario(MOD_QPSK, 4'b1111, 4, 4, 0);
    missed_mixed = 1'b0;
    skew = '{0, 6, 2, 11};
    lock_all(FRAME_OFFSET - 100, 0);
    force_missed(6, 4'b1111);
    at(FRAME_OFFSET + 2 + 6 * FRAME_4 + 40, 2, 1'b0, 2);
    at(FRAME_OFFSET + 2 + 8 * FRAME_4 + 50, 2, 1'b1, 2);
    force_missed(11, 4'b1101);
    at(FRAME_OFFSET + 6 + 11 * FRAME_4 + 30, 1, 1'b0, 6);
    at(FRAME_OFFSET + 6 + 13 * FRAME_4 + 50, 1, 1'b1, 6);
    run_clocks(FRAME_OFFSET + 17 * FRAME_4);
    finish_scenario("missed frame with an unlock inside", 1'b1, 1, 1);
    if (missed_cut != 1) begin
      fail($sformatf("%0d missed frames with a lane that stopped inside, expected 1", missed_cut));
    end

    $display("missed frames %0d, frames with a missed lane kept %0d", missed_total, kept_total);
    if (frames_checked < 150) fail($sformatf("only %0d frames checked", frames_checked));
    if (errors == 0) begin
      $display("PASS cfec_deskew_tb N=%0d: %0d frames, %0d clocks checked, latency %0d", N,
               frames_checked, beats_checked, latency);
    end else begin
      $fatal(1, "FAIL cfec_deskew_tb N=%0d: %0d errors", N, errors);
    end
    $finish;
  end

endmodule
