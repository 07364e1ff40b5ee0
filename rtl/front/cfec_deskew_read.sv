// Read side of the deskew: frame timer, synchronization and the per-frame lane decision.
module cfec_deskew_read
  import cfec_pkg::*;
#(
    parameter  int BUFFER_CLOCKS = 128,
    localparam int ADDRESS_W     = $clog2(BUFFER_CLOCKS),
    localparam int AGE_W         = 9,
    localparam int WRITTEN_W     = 8
) (
    input logic clk,
    input logic rst_n,
    input logic tick,   // valid input clock, aligned with the lane write sides

    // Active configuration
    input modulation_e             modulation,
    input logic                    three_core,
    input logic        [      1:0] rel_threshold,
    input logic        [CORES-1:0] core_enable,
    input logic        [      7:0] read_margin,
    input logic        [      7:0] lost_frames,
    input logic                    resync_request,

    // Physical lanes
    input logic [CORES-1:0]                locked,
    input logic [CORES-1:0]                start_write,
    input logic [CORES-1:0]                data_write,
    input logic [CORES-1:0][         15:0] start_count,
    input logic [CORES-1:0]                newest_valid,
    input logic [CORES-1:0]                newest_open,
    input logic [CORES-1:0][         15:0] newest_count,
    input logic [CORES-1:0][ADDRESS_W-1:0] newest_address,
    input logic [CORES-1:0][    AGE_W-1:0] newest_age,
    input logic [CORES-1:0][WRITTEN_W-1:0] newest_written,
    input logic [CORES-1:0]                previous_valid,
    input logic [CORES-1:0][         15:0] previous_count,
    input logic [CORES-1:0][ADDRESS_W-1:0] previous_address,
    input logic [CORES-1:0][    AGE_W-1:0] previous_age,
    input logic [CORES-1:0][WRITTEN_W-1:0] previous_written,

    // Core-ID map
    input logic [CORES-1:0]      physical_mapped,
    input logic [CORES-1:0]      logical_mapped,
    input logic [CORES-1:0][1:0] logical_source,

    // Buffer reads, one data clock of every lane per valid clock
    output logic [CORES-1:0]                read_enable,
    output logic [CORES-1:0][ADDRESS_W-1:0] read_address,
    output logic                            read_valid,
    output logic                            read_frame_start,
    output logic                            read_discontinuity,
    output logic                            read_three_core,
    output logic [      1:0]                read_rel_threshold,
    output logic [CORES-1:0]                read_lane_served,    // per logical lane
    output logic [CORES-1:0][          1:0] read_lane_source,

    // Status
    output logic synced,
    output logic skew_overflow,  // pulse
    output logic resync,  // pulse
    output logic resync_decided,  // pulse, first clock in which a resynchronization is known
    output logic frame_boundary,  // pulse, the last clock before a read-side frame
    output logic [CORES-1:0] frame_core_enable  // enables of the frames being decided
);

  // LIMITS
  localparam int FRAME_4 = OH_CLOCKS + DATA_CLOCKS_4;
  localparam int FRAME_3 = OH_CLOCKS + DATA_CLOCKS_3;
  localparam int POSITION_W = $clog2(FRAME_3 + 1);
  localparam int SKEW_QPSK = 32;
  localparam int SKEW_16QAM = 64;
  localparam int MARGIN_MAX = 48;
  localparam int LAG_SLACK = 8;
  localparam int DECISION_CLOCKS = 5;  // valid clocks from a frame's read time to its first read
  localparam int LEAD_W = AGE_W + 2;
  localparam int COUNTDOWN_W = $clog2(FRAME_3 + MARGIN_MAX + 1);

  // The buffer must hold the earliest lane that can still be served, plus the
  // decision clocks, without a write meeting a read of the same word
  if (MARGIN_MAX + SKEW_16QAM + DECISION_CLOCKS >= BUFFER_CLOCKS) begin : g_bad_buffer
    $error("cfec_deskew_read: %0d data clocks of buffer cannot hold the skew limit", BUFFER_CLOCKS);
  end

  typedef enum logic [1:0] {
    HUNT   = 2'd0,
    WINDOW = 2'd1,
    DELAY  = 2'd2,
    RUN    = 2'd3
  } state_e;

  typedef logic signed [LEAD_W-1:0] lead_t;

  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [WRITTEN_W-1:0] WRITTEN_MAX = '1;

  // LIVE CONFIGURATION
  logic [POSITION_W-1:0] live_frame;
  logic [7:0] live_limit;
  logic [7:0] live_margin;

  assign live_frame = three_core ? POSITION_W'(FRAME_3) : POSITION_W'(FRAME_4);
  assign live_limit = modulation == MOD_16QAM ? 8'(SKEW_16QAM) : 8'(SKEW_QPSK);
  // A margin of zero would leave the latest lane one clock late at every
  // frame, so it acts as one
  always_comb begin
    if (read_margin > 8'(MARGIN_MAX)) begin
      live_margin = 8'(MARGIN_MAX);
    end else if (read_margin == '0) begin
      live_margin = 8'd1;
    end else begin
      live_margin = read_margin;
    end
  end

  // BOUNDARY SETTINGS
  // A frame is timed, decided and read with the settings in force in the
  // boundary clock before it. An apply loads in that clock, so it governs
  // the frames from the next boundary on.
  logic [POSITION_W-1:0] boundary_frame;
  logic [7:0] boundary_limit;
  logic [7:0] boundary_margin;
  logic [7:0] boundary_lost;
  logic boundary_three_core;
  logic [1:0] boundary_rel_threshold;
  logic [CORES-1:0] boundary_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_frame <= POSITION_W'(FRAME_4);
      boundary_limit <= 8'(SKEW_QPSK);
      boundary_margin <= 8'd1;
      boundary_lost <= '0;
      boundary_three_core <= 1'b0;
      boundary_rel_threshold <= 2'd3;
      boundary_enable <= '1;
    end else if (frame_boundary) begin
      boundary_frame <= live_frame;
      boundary_limit <= live_limit;
      boundary_margin <= live_margin;
      boundary_lost <= lost_frames;
      boundary_three_core <= three_core;
      boundary_rel_threshold <= rel_threshold;
      boundary_enable <= core_enable;
    end
  end

  assign frame_core_enable = boundary_enable;

  // WRITE TRACKING
  // A frame being read counts the data clocks its lane wrote. Counting stops
  // when the lane starts another frame, and reads past the count are erased.
  // A lane that unlocks writes nothing until its next start.
  function automatic logic [WRITTEN_W:0] tracked(input logic [WRITTEN_W-1:0] written,
                                                 input logic following, input logic starting,
                                                 input logic writing);
    logic [WRITTEN_W-1:0] next_written;
    logic next_following;
    next_written   = written;
    next_following = following && !starting;
    if (next_following && writing && written != WRITTEN_MAX) begin
      next_written = written + 1'b1;
    end
    return {next_following, next_written};
  endfunction

  // STATE
  state_e state;
  logic [POSITION_W-1:0] position;
  logic [POSITION_W-1:0] frame_length;
  logic [15:0] read_count;
  logic [15:0] target_count;
  logic [7:0] window_clocks;
  logic [7:0] last_distance;
  logic [COUNTDOWN_W-1:0] countdown;
  logic first_after_sync;
  logic resync_pending;
  logic [7:0] lost_count;
  logic [CORES-1:0] overflow_state;

  // Decision stages, one valid clock apart
  logic s0_valid;
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic resync_now;

  // HUNT AND WINDOW
  logic any_start;
  logic [15:0] first_count;
  logic target_started;
  logic [7:0] distance_now;
  logic [COUNTDOWN_W-1:0] delay;
  logic search_restart;  // boundary clock, where the search starts again
  logic search_kept;
  logic search_found;  // a start has been seen since the last boundary
  logic search_found_next;

  always_comb begin
    any_start   = |start_write;
    first_count = '0;
    for (int lane = CORES - 1; lane >= 0; lane--) begin
      if (start_write[lane]) first_count = start_count[lane];
    end
    target_started = 1'b0;
    for (int lane = 0; lane < CORES; lane++) begin
      if (start_write[lane] && start_count[lane] == target_count) target_started = 1'b1;
    end
  end

  assign distance_now = target_started ? '0 : last_distance + 1'b1;
  assign search_restart = frame_boundary && (state == RUN || state == DELAY);
  assign search_kept = search_found && !search_restart;
  assign search_found_next = any_start || search_kept;
  assign delay = COUNTDOWN_W'(live_frame) + COUNTDOWN_W'(live_margin) - COUNTDOWN_W'(distance_now);

  // TIMER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= HUNT;
      position <= '0;
      frame_length <= POSITION_W'(FRAME_4);
      read_count <= '0;
      target_count <= '0;
      window_clocks <= '0;
      last_distance <= '0;
      countdown <= '0;
      first_after_sync <= 1'b0;
      search_found <= 1'b0;
    end else if (tick) begin
      case (state)
        HUNT: begin
          position <= position >= live_frame - 1'b1 ? '0 : position + 1'b1;
          if (any_start) begin
            state <= WINDOW;
            target_count <= first_count;
            window_clocks <= 8'd1;
            last_distance <= '0;
          end
        end
        WINDOW: begin
          position <= position >= live_frame - 1'b1 ? '0 : position + 1'b1;
          last_distance <= distance_now;
          window_clocks <= window_clocks + 1'b1;
          if (window_clocks >= live_limit) begin
            state <= DELAY;
            countdown <= delay;
          end
        end
        DELAY: begin
          countdown <= countdown - 1'b1;
          if (countdown == COUNTDOWN_W'(2)) begin
            state <= RUN;
            position <= '0;
            frame_length <= live_frame;
            read_count <= target_count + 1'b1;
            first_after_sync <= 1'b1;
          end
        end
        default: begin
          position <= position == frame_length - 1'b1 ? '0 : position + 1'b1;
          if (s0_valid) begin
            read_count <= read_count + 1'b1;
          end
          if (s3_valid && resync_now) begin
            state <= search_found_next ? WINDOW : HUNT;
          end else if (s3_valid) begin
            first_after_sync <= 1'b0;
          end
          if (s0_valid) begin
            frame_length <= boundary_frame;
          end
        end
      endcase

      // SEARCH AFTER A RESYNCHRONIZATION
      // Every frame searches again from its boundary clock on, the boundary
      // that ends the delay included, so that a resynchronization, which
      // acts four valid clocks after the read time, has seen every start
      // written since that boundary.
      if (state == RUN || search_restart) begin
        search_found <= search_found_next;
        if (any_start && !search_kept) begin
          target_count  <= first_count;
          window_clocks <= 8'd1;
          last_distance <= '0;
        end else if (search_kept) begin
          last_distance <= distance_now;
          window_clocks <= window_clocks + 1'b1;
        end
      end
    end
  end

  // A clock with rst_n low takes nothing, so it is never a boundary
  always_comb begin
    frame_boundary = 1'b0;
    if (tick && rst_n) begin
      case (state)
        DELAY: frame_boundary = countdown == COUNTDOWN_W'(2);
        RUN: frame_boundary = position == frame_length - 1'b1;
        default: frame_boundary = position >= live_frame - 1'b1;
      endcase
    end
  end

  // The read side stops counting as synchronized once a decision to
  // resynchronize is known, a clock after the decision stage, so that an
  // apply taken from then on loads at once and a late request is dropped.
  logic leaving;

  assign synced = rst_n && state == RUN && !leaving;

  // STAGE 0: SNAPSHOT AT THE READ TIME OF DATA CLOCK 0
  logic frame_tick;
  logic [CORES-1:0] s0_known;
  logic [CORES-1:0] s0_locked;
  logic [CORES-1:0] s0_hit;
  logic [CORES-1:0] s0_same;
  logic [CORES-1:0] s0_behind;
  logic [CORES-1:0] s0_ahead;
  logic [CORES-1:0][AGE_W-1:0] s0_newest_age;
  logic [CORES-1:0][AGE_W-1:0] s0_age;
  logic [CORES-1:0] s0_enable;
  logic [CORES-1:0] s0_physical_mapped;
  logic [CORES-1:0] s0_logical_mapped;
  logic [CORES-1:0][1:0] s0_logical_source;

  logic [CORES-1:0][ADDRESS_W-1:0] snap_base;
  logic [CORES-1:0][WRITTEN_W-1:0] snap_written;
  logic [CORES-1:0] snap_following;

  assign frame_tick = tick && state == RUN && position == '0;

  // STARTS SINCE LOCK
  // A lane takes part in the spread, the late rule and the overflow only once
  // it has written the start of the frame just read in its current lock. Its
  // last three starts hold that start whenever its newest start is within a
  // frame of the read count and its counts run on, so a third count is kept
  // beside the lane's newest and previous ones.
  logic [CORES-1:0] earlier_valid;
  logic [CORES-1:0][15:0] earlier_count;
  logic [15:0] last_count;  // frame just read
  logic [CORES-1:0] wrote_last;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < CORES; lane++) begin
      if (!rst_n || !locked[lane]) begin
        earlier_valid[lane] <= 1'b0;
        earlier_count[lane] <= '0;
      end else if (start_write[lane]) begin
        earlier_valid[lane] <= previous_valid[lane];
        earlier_count[lane] <= previous_count[lane];
      end
    end
  end

  assign last_count = read_count - 1'b1;

  always_comb begin
    for (int lane = 0; lane < CORES; lane++) begin
      wrote_last[lane] = (newest_valid[lane] && newest_count[lane] == last_count)
          || (previous_valid[lane] && previous_count[lane] == last_count)
          || (earlier_valid[lane] && earlier_count[lane] == last_count);
    end
  end

  // MAP AT THE BOUNDARY
  // An apply that stops a core takes its lane out of the map one clock after
  // the load. The frame at that boundary keeps the map of the clock after the
  // boundary, so idle clocks before its read time cannot drop the lane.
  logic after_boundary;
  logic [CORES-1:0] held_physical_mapped;
  logic [CORES-1:0] held_logical_mapped;
  logic [CORES-1:0][1:0] held_logical_source;
  logic [CORES-1:0] decision_physical_mapped;
  logic [CORES-1:0] decision_logical_mapped;
  logic [CORES-1:0][1:0] decision_logical_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_boundary <= 1'b0;
      held_physical_mapped <= '0;
      held_logical_mapped <= '0;
      held_logical_source <= '0;
    end else begin
      after_boundary <= frame_boundary;
      if (after_boundary) begin
        held_physical_mapped <= physical_mapped;
        held_logical_mapped  <= logical_mapped;
        held_logical_source  <= logical_source;
      end
    end
  end

  assign decision_physical_mapped = after_boundary ? physical_mapped : held_physical_mapped;
  assign decision_logical_mapped  = after_boundary ? logical_mapped : held_logical_mapped;
  assign decision_logical_source  = after_boundary ? logical_source : held_logical_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_known <= '0;
      s0_locked <= '0;
      s0_hit <= '0;
      s0_same <= '0;
      s0_behind <= '0;
      s0_ahead <= '0;
      s0_newest_age <= '0;
      s0_age <= '0;
      s0_enable <= '0;
      s0_physical_mapped <= '0;
      s0_logical_mapped <= '0;
      s0_logical_source <= '0;
      snap_base <= '0;
      snap_written <= '0;
      snap_following <= '0;
    end else if (tick) begin
      s0_valid <= frame_tick;
      for (int lane = 0; lane < CORES; lane++) begin
        if (frame_tick) begin
          logic hit_newest;
          logic hit_previous;
          logic [15:0] difference;
          hit_newest   = newest_valid[lane] && newest_count[lane] == read_count;
          hit_previous = previous_valid[lane] && previous_count[lane] == read_count;
          difference   = read_count - newest_count[lane];
          s0_known[lane] <= locked[lane] && wrote_last[lane];
          s0_locked[lane] <= locked[lane];
          s0_hit[lane] <= hit_newest || hit_previous;
          s0_same[lane] <= difference == 16'd0;
          s0_behind[lane] <= difference == 16'd1;
          s0_ahead[lane] <= difference == 16'hFFFF;
          s0_newest_age[lane] <= newest_age[lane];
          s0_age[lane] <= hit_newest ? newest_age[lane] : previous_age[lane];
          snap_base[lane] <= hit_newest ? newest_address[lane] : previous_address[lane];
          {snap_following[lane], snap_written[lane]} <= hit_newest ? tracked(
              newest_written[lane], newest_open[lane], start_write[lane], data_write[lane]
          ) : {1'b0, previous_written[lane]};
        end else begin
          {snap_following[lane], snap_written[lane]} <= tracked(
              snap_written[lane], snap_following[lane], start_write[lane], data_write[lane]);
        end
      end
      if (frame_tick) begin
        s0_enable <= boundary_enable;
        s0_physical_mapped <= decision_physical_mapped;
        s0_logical_mapped <= decision_logical_mapped;
        s0_logical_source <= decision_logical_source;
      end
    end
  end

  // STAGE 1: LEADS AND FRAME CONFIGURATION
  logic [7:0] config_limit;
  logic [7:0] config_lost;
  logic config_three_core;
  logic [1:0] config_rel_threshold;
  lead_t [CORES-1:0] s1_lead;
  logic [CORES-1:0] s1_far;
  logic [CORES-1:0] s1_servable;
  logic [CORES-1:0] s1_early;
  logic [CORES-1:0] s1_known;
  logic [CORES-1:0] s1_enable;
  logic [CORES-1:0] s1_physical_mapped;
  logic [CORES-1:0] s1_logical_mapped;
  logic [CORES-1:0][1:0] s1_logical_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      config_limit <= 8'(SKEW_QPSK);
      config_lost <= '0;
      config_three_core <= 1'b0;
      config_rel_threshold <= 2'd3;
      s1_lead <= '0;
      s1_far <= '0;
      s1_servable <= '0;
      s1_early <= '0;
      s1_known <= '0;
      s1_enable <= '0;
      s1_physical_mapped <= '0;
      s1_logical_mapped <= '0;
      s1_logical_source <= '0;
    end else if (tick) begin
      s1_valid <= s0_valid;
      if (s0_valid) begin
        config_limit <= boundary_limit;
        config_lost <= boundary_lost;
        config_three_core <= boundary_three_core;
        config_rel_threshold <= boundary_rel_threshold;
        for (int lane = 0; lane < CORES; lane++) begin
          lead_t age;
          age = lead_t'(s0_newest_age[lane]);
          if (s0_behind[lane]) begin
            s1_lead[lane] <= age - lead_t'(boundary_frame);
          end else if (s0_ahead[lane]) begin
            s1_lead[lane] <= age + lead_t'(boundary_frame);
          end else begin
            s1_lead[lane] <= age;
          end
          s1_far[lane] <= !(s0_same[lane] || s0_behind[lane] || s0_ahead[lane])
              || s0_newest_age[lane] == AGE_MAX;
          s1_servable[lane] <= s0_locked[lane] && s0_hit[lane]
              && {1'b0, s0_age[lane]} <= {1'b0, boundary_margin} + {1'b0, boundary_limit};
          s1_early[lane] <= {1'b0, s0_age[lane]} > {1'b0, boundary_margin} + 9'(LAG_SLACK);
        end
        s1_known <= s0_known;
        s1_enable <= s0_enable;
        s1_physical_mapped <= s0_physical_mapped;
        s1_logical_mapped <= s0_logical_mapped;
        s1_logical_source <= s0_logical_source;
      end
    end
  end

  // STAGE 2: SPREAD AND SERVED LANES
  function automatic lead_t lower(input logic left_valid, input lead_t left,
                                  input logic right_valid, input lead_t right);
    return left_valid && (!right_valid || left < right) ? left : right;
  endfunction

  function automatic lead_t higher(input logic left_valid, input lead_t left,
                                   input logic right_valid, input lead_t right);
    return left_valid && (!right_valid || left > right) ? left : right;
  endfunction

  if (CORES != 4) begin : g_bad_cores
    $error("cfec_deskew_read: the spread tree is built for four lanes");
  end

  // Spread over lane pairs, then over both pairs
  logic [CORES-1:0] counted;
  logic [1:0] pair_counted;
  lead_t [1:0] pair_smallest;
  lead_t [1:0] pair_largest;
  lead_t smallest;
  lead_t largest;

  assign counted = s1_known & ~s1_far;

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    assign pair_counted[pair] = counted[2*pair] || counted[2*pair+1];
    assign pair_smallest[pair] = lower(
        counted[2*pair], s1_lead[2*pair], counted[2*pair+1], s1_lead[2*pair+1]
    );
    assign pair_largest[pair] = higher(
        counted[2*pair], s1_lead[2*pair], counted[2*pair+1], s1_lead[2*pair+1]
    );
  end

  assign smallest = lower(pair_counted[0], pair_smallest[0], pair_counted[1], pair_smallest[1]);
  assign largest  = higher(pair_counted[0], pair_largest[0], pair_counted[1], pair_largest[1]);

  lead_t s2_latest;
  lead_t s2_earliest;
  logic [CORES-1:0] s2_unservable;
  logic [CORES-1:0] s2_usable;
  logic [CORES-1:0] s2_served;
  logic [CORES-1:0] s2_early;
  logic [CORES-1:0] s2_enable;
  logic [CORES-1:0][1:0] s2_logical_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_latest <= '0;
      s2_earliest <= '0;
      s2_unservable <= '0;
      s2_usable <= '0;
      s2_served <= '0;
      s2_early <= '0;
      s2_enable <= '0;
      s2_logical_source <= '0;
    end else if (tick) begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_latest <= |counted ? smallest : '0;
        s2_earliest <= |counted ? largest : '0;
        // A lane whose newest start is over a frame away from the read count
        // (a marker error that passed its check) has no lead of this frame. It
        // is left out of the spread, the late rule and the overflow.
        s2_unservable <= s1_known & ~s1_far & ~s1_servable;
        s2_usable <= s1_servable & s1_physical_mapped;
        for (int lane = 0; lane < CORES; lane++) begin
          s2_served[lane] <= s1_logical_mapped[lane] && s1_servable[s1_logical_source[lane]];
        end
        s2_early <= s1_early;
        s2_enable <= s1_enable;
        s2_logical_source <= s1_logical_source;
      end
    end
  end

  // STAGE 3: RESYNCHRONIZATION RULES
  logic within_limit;
  logic rule_late;
  logic rule_lag;
  logic rule_lost;
  logic s3_loaded;
  logic [CORES-1:0] s3_overflow;
  logic [CORES-1:0] s3_served;
  logic [CORES-1:0] s3_physical_served;
  logic [CORES-1:0][1:0] s3_logical_source;
  logic s3_none_served;

  assign within_limit = (LEAD_W + 1)'(s2_earliest) - (LEAD_W + 1)'(s2_latest)
      <= (LEAD_W + 1)'(config_limit);
  assign rule_late = |s2_unservable && within_limit;
  assign rule_lag = |s2_enable && &(s2_usable | ~s2_enable) && &(s2_early | ~s2_enable);
  // The lost rule counts frames already read, and a count of zero acts as one
  assign rule_lost = lost_count >= (config_lost == '0 ? 8'd1 : config_lost);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_loaded <= 1'b0;
    end else begin
      s3_loaded <= tick && s2_valid;
    end
  end

  // The decision is final once stage 3 holds it, a few valid clocks before
  // the act stage, so the interleaver hears of it as early as possible.
  assign resync_decided = s3_loaded && resync_now;
  assign leaving = s3_valid && resync_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      resync_now <= 1'b0;
      s3_overflow <= '0;
      s3_served <= '0;
      s3_physical_served <= '0;
      s3_logical_source <= '0;
      s3_none_served <= 1'b0;
    end else if (tick) begin
      s3_valid <= s2_valid;
      if (s2_valid) begin
        // A request taken in the decision clock itself still joins it
        resync_now <= rule_late || rule_lag || rule_lost || resync_pending || resync_request;
        s3_overflow <= within_limit ? '0 : s2_unservable;
        s3_served <= s2_served;
        s3_physical_served <= s2_usable;
        s3_logical_source <= s2_logical_source;
        s3_none_served <= ~|s2_served;
      end
    end
  end

  // STAGE 4: ACT
  logic reading;
  logic [POSITION_W-1:0] read_index;
  logic [CORES-1:0][ADDRESS_W-1:0] read_base;
  logic [CORES-1:0][WRITTEN_W-1:0] read_written;
  logic [CORES-1:0] read_following;
  logic [CORES-1:0] frame_physical_served;
  logic [CORES-1:0] frame_served;
  logic [CORES-1:0][1:0] frame_source;
  logic frame_discontinuity;
  logic [POSITION_W-1:0] frame_data;  // data clocks of the frame being read
  logic frame_three_core;
  logic [1:0] frame_rel_threshold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skew_overflow <= 1'b0;
      resync <= 1'b0;
      overflow_state <= '0;
      lost_count <= '0;
      resync_pending <= 1'b0;
    end else begin
      skew_overflow <= 1'b0;
      resync <= 1'b0;
      if (state != RUN) begin
        resync_pending <= 1'b0;
      end else if (resync_request && !leaving) begin
        resync_pending <= 1'b1;
      end
      if (tick && s3_valid) begin
        skew_overflow  <= |(s3_overflow & ~overflow_state);
        overflow_state <= s3_overflow;
        if (resync_now) begin
          resync <= 1'b1;
          resync_pending <= 1'b0;
          lost_count <= '0;
        end else if (s3_none_served) begin
          lost_count <= lost_count == 8'hFF ? lost_count : lost_count + 1'b1;
        end else begin
          lost_count <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      read_index <= '0;
      read_base <= '0;
      read_written <= '0;
      read_following <= '0;
      frame_physical_served <= '0;
      frame_served <= '0;
      frame_source <= '0;
      frame_data <= POSITION_W'(DATA_CLOCKS_4);
      frame_discontinuity <= 1'b0;
      frame_three_core <= 1'b0;
      frame_rel_threshold <= 2'd3;
    end else if (tick) begin
      if (s3_valid && !resync_now) begin
        reading <= 1'b1;
        read_index <= '0;
        read_base <= snap_base;
        for (int lane = 0; lane < CORES; lane++) begin
          {read_following[lane], read_written[lane]} <= tracked(
              snap_written[lane], snap_following[lane], start_write[lane], data_write[lane]);
        end
        frame_physical_served <= s3_physical_served;
        frame_served <= s3_served;
        frame_source <= s3_logical_source;
        frame_data <= config_three_core ? POSITION_W'(DATA_CLOCKS_3)
            : POSITION_W'(DATA_CLOCKS_4);
        frame_discontinuity <= first_after_sync;
        frame_three_core <= config_three_core;
        frame_rel_threshold <= config_rel_threshold;
      end else begin
        if (reading) begin
          read_index <= read_index + 1'b1;
          if (read_index == frame_data - 1'b1) begin
            reading <= 1'b0;
          end
        end
        for (int lane = 0; lane < CORES; lane++) begin
          {read_following[lane], read_written[lane]} <= tracked(
              read_written[lane], read_following[lane], start_write[lane], data_write[lane]);
        end
      end
    end
  end

  // READS
  logic [CORES-1:0] lane_written;

  always_comb begin
    for (int lane = 0; lane < CORES; lane++) begin
      lane_written[lane] = {1'b0, read_index} < (POSITION_W + 1)'(read_written[lane]);
      read_enable[lane] = tick && reading && frame_physical_served[lane] && lane_written[lane];
      read_address[lane] = read_base[lane] + ADDRESS_W'(read_index);
      read_lane_served[lane] = frame_served[lane] && lane_written[frame_source[lane]];
    end
  end

  assign read_valid = tick && reading;
  assign read_frame_start = read_index == '0;
  assign read_discontinuity = frame_discontinuity;
  assign read_three_core = frame_three_core;
  assign read_rel_threshold = frame_rel_threshold;
  assign read_lane_source = frame_source;

endmodule
