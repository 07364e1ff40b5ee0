// Assertions bound into every frame aligner.
module cfec_aligner_checker
  import cfec_pkg::*;
(
    input logic                      clk,
    input logic                      local_reset,
    input logic                      three_core,
    input logic                      input_valid,
    input logic                      input_erased,
    input logic                      lane_valid,
    input logic                      lane_line_valid,
    input logic                      lane_frame_start,
    input logic                      lane_locked,
    input logic                      lane_lock_lost,
    input logic                      lane_core_id_valid,
    input logic                      lane_erased,
    input logic                      lane_missed_mark,
    input logic  [              1:0] state,
    input logic                      qam_3,
    input logic  [             15:0] frame_offset,
    input logic                      frame_valid,         // valid clock of the frame state
    input logic  [             15:0] position,
    input logic  [LANES_PER_POL-1:0] offset_match         // alignment word found per offset
);

  localparam int QAM_SYMBOLS = LANES_PER_POL / 2;
  localparam int OFFSET_W = $clog2(LANES_PER_POL);
  localparam logic [1:0] HUNT = 2'd0;
  localparam logic [1:0] LOCK = 2'd2;

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;
  logic frame_open = 1'b0;
  int   data_clocks = 0;

  // The lane output trails the frame state by two clocks, and after a change
  // of core count the last data clocks of the old frame are still on their
  // way out, so the frame length follows the core count two clocks back.
  localparam int LANE_DELAY = 2;
  logic [LANE_DELAY-1:0] three_core_line = '0;
  logic                  lane_three_core;

  assign lane_three_core = three_core_line[LANE_DELAY-1];

  always @(posedge clk) begin
    started <= 1'b1;
    three_core_line <= {three_core_line[LANE_DELAY-2:0], three_core};
    if (local_reset || lane_lock_lost) begin
      frame_open  <= 1'b0;
      data_clocks <= 0;
    end else if (lane_valid) begin
      frame_open  <= 1'b1;
      data_clocks <= lane_frame_start ? 1 : data_clocks + 1;
    end
  end

  // MISSED FRAMES
  // Every expected start in lock leaves its verdict here, and the lane takes
  // the newest one with data clock 0 of the frame it starts. Out of lock the
  // verdict is cleared, because a frame that starts a lock has matched.
  logic                  start_missed = 1'b0;
  logic [LANE_DELAY-1:0] missed_line = '0;
  logic                  frame_missed = 1'b0;  // frame at the lane output
  logic                  lane_missed;

  always @(posedge clk) begin
    if (local_reset || state != LOCK) begin
      start_missed <= 1'b0;
    end else if (frame_valid && position == '0) begin
      start_missed <= !offset_match[frame_offset[OFFSET_W-1:0]];
    end
    missed_line <= {missed_line[LANE_DELAY-2:0], start_missed};
    if (lane_valid && lane_frame_start) frame_missed <= missed_line[LANE_DELAY-1];
  end

  assign lane_missed = lane_frame_start ? missed_line[LANE_DELAY-1] : frame_missed;

  // COMBINER ERASURES
  // A data clock holds the tail of one input word and, off a clock boundary,
  // the head of the next valid word. It leaves ALIGNER_DEPTH clocks after the
  // second word entered.
  logic                           input_erased_before = 1'b0;
  logic [ALIGNER_DEPTH-1:0]       tail_erased_line = '0;
  logic [ALIGNER_DEPTH-1:0]       head_erased_line = '0;
  logic [   LANE_DELAY-1:0][15:0] offset_line = '0;
  logic                           combiner_erased;

  always @(posedge clk) begin
    if (input_valid && !local_reset) input_erased_before <= input_erased;
    tail_erased_line <= {tail_erased_line[ALIGNER_DEPTH-2:0], input_erased_before};
    head_erased_line <= {head_erased_line[ALIGNER_DEPTH-2:0], input_erased};
    offset_line <= {offset_line[LANE_DELAY-2:0], frame_offset};
  end

  assign combiner_erased = tail_erased_line[ALIGNER_DEPTH-1]
      || (offset_line[LANE_DELAY-1] != '0 && head_erased_line[ALIGNER_DEPTH-1]);

  a_missed_frame_marked :
  assert property (@(posedge clk) disable iff (local_reset)
      started && lane_valid |-> lane_missed_mark == lane_missed)
  else $error("the missed mark of a data clock is %0b, its frame's word %s", lane_missed_mark,
              lane_missed ? "missed" : "matched");

  a_erasure_from_combiner :
  assert property (@(posedge clk) disable iff (local_reset)
      started && lane_valid && !combiner_erased |-> !lane_erased)
  else $error("a data clock left erased without a combiner erasure");

  // LANE OUTPUT
  a_valid_known :
  assert property (@(posedge clk) started && !local_reset |-> !$isunknown(
      {lane_valid, lane_locked, lane_lock_lost, lane_core_id_valid}
  ))
  else $error("aligner lane controls are unknown");

  a_data_on_line_valid :
  assert property (@(posedge clk) started && lane_valid |-> lane_line_valid)
  else $error("a data clock left the aligner outside a valid input clock");

  a_data_when_locked :
  assert property (@(posedge clk) started && lane_valid |-> lane_locked)
  else $error("a data clock left an unlocked lane");

  a_first_clock_starts :
  assert property (@(posedge clk) disable iff (local_reset)
      started && lane_valid && !frame_open |-> lane_frame_start)
  else $error("data left the aligner before the start of a frame");

  a_whole_frames :
  assert property (@(posedge clk) disable iff (local_reset)
      started && lane_valid && lane_frame_start && frame_open |->
      data_clocks == (lane_three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4))
  else $error("a frame ended after %0d data clocks", data_clocks);

  a_frame_length :
  assert property (@(posedge clk) disable iff (local_reset)
      started && lane_valid && !lane_frame_start |->
      data_clocks < (lane_three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4))
  else $error("a frame ran past its data clocks");

  a_lock_lost_edge :
  assert property (@(posedge clk) disable iff (local_reset)
      started && lane_lock_lost |-> !lane_locked && $past(
      lane_locked
  ))
  else $error("lock lost pulse without a falling lock");

  a_id_needs_lock :
  assert property (@(posedge clk) disable iff (local_reset)
      started && lane_core_id_valid |-> lane_locked || lane_lock_lost || $past(
      lane_locked
  ))
  else $error("a core ID is held by a lane that is not locked");

  // FRAME STATE
  a_state_legal :
  assert property (@(posedge clk) started && !local_reset |-> state <= LOCK)
  else $error("aligner state %0d is not legal", state);

  a_qam_offset :
  assert property (@(posedge clk) started && !local_reset && state != HUNT && qam_3 |->
      int'(frame_offset) < QAM_SYMBOLS)
  else $error("16QAM frame offset %0d beyond the clock", frame_offset);

endmodule

bind cfec_aligner cfec_aligner_checker u_checker (
    .clk               (clk),
    .local_reset       (local_reset),
    .three_core        (three_before),
    .input_valid       (soft_in.valid),
    .input_erased      (soft_in.erased),
    .lane_valid        (lane.valid),
    .lane_line_valid   (lane.line_valid),
    .lane_frame_start  (lane.frame_start),
    .lane_locked       (lane.locked),
    .lane_lock_lost    (lane.lock_lost),
    .lane_core_id_valid(lane.core_id_valid),
    .lane_erased       (lane.erased),
    .lane_missed_mark  (lane.missed),
    .state             (state),
    .qam_3             (qam_before),
    .frame_offset      (16'(frame_offset)),
    .frame_valid       (valid_3),
    .position          (16'(position)),
    .offset_match      (match_3)
);
