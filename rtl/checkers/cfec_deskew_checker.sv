// Assertions bound into the deskew read side and its output.
module cfec_deskew_checker
  import cfec_pkg::*;
#(
    parameter int WRITTEN_W = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            tick,
    input logic [CORES-1:0]                line_valid,
    input logic                            lane_write,       // any lane writes its buffer
    input logic                            start_write,      // any lane writes a frame start
    input logic                            search_found,
    input logic [CORES-1:0]                previous_valid,
    input logic [CORES-1:0]                earlier_valid,
    input logic                            reading,
    input logic                            start_frame,      // a decision starts a read
    input logic [      7:0]                read_index,
    input logic [      7:0]                frame_data,
    input logic [CORES-1:0]                read_enable,
    input logic [CORES-1:0][WRITTEN_W-1:0] read_written,
    input logic                            synced,
    input logic                            resync_decided,
    input logic                            resync_pending,
    input logic                            skew_overflow,
    input logic                            resync,
    input logic                            frame_boundary,
    input logic                            out_valid,
    input logic                            out_frame_start,
    input logic                            out_three_core,
    input logic                            out_frame_missed,
    input logic                            out_lanes_erased,   // every lane erased or substituted
    input logic                            out_soft_zero,
    input logic                            out_resync
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // STATUS
  a_status_known :
  assert property (@(posedge clk) started && rst_n |-> !$isunknown(
      {synced, skew_overflow, resync, frame_boundary, out_valid, reading}
  ))
  else $error("deskew status is unknown");

  // line_valid must mark exactly the clocks in which the lanes advance, or the
  // ages and write counts of the frame starts drift
  a_write_on_valid_clock :
  assert property (@(posedge clk) disable iff (!rst_n) started && lane_write |-> tick)
  else $error("a lane wrote its buffer outside a valid clock, line_valid is misaligned");

  a_line_valid_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> line_valid == '0 || line_valid == '1)
  else $error("the lanes disagree on the valid input clocks (%b)", line_valid);

  a_boundary_on_valid_clock :
  assert property (@(posedge clk) disable iff (!rst_n) frame_boundary |-> tick)
  else $error("frame boundary outside a valid clock");

  // SYNCHRONIZED STATE
  logic synced_before;
  logic boundary_before;
  logic reset_before;
  logic pending_before;

  always_ff @(posedge clk) begin
    synced_before   <= synced;
    boundary_before <= frame_boundary;
    reset_before    <= !rst_n;
    pending_before  <= resync_pending;
  end

  a_synced_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && synced && !synced_before |-> boundary_before)
  else $error("read side synchronized without a frame boundary before");

  a_unsynced_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) started && resync_decided |-> !synced)
  else $error("read side still synchronized after a decision to resynchronize");

  a_leave_only_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !reset_before && synced_before && !synced |-> resync_decided)
  else $error("read side left the synchronized state without a decision");

  a_request_dropped_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !synced_before && !pending_before |-> !resync_pending)
  else $error("resynchronization request taken while not synchronized");

  // SEARCH AFTER A RESYNCHRONIZATION
  logic start_seen;  // a start written since the last frame boundary

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= 1'b0;
    end else if (frame_boundary) begin
      start_seen <= start_write;
    end else if (tick && start_write) begin
      start_seen <= 1'b1;
    end
  end

  a_search_from_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && synced |-> search_found == start_seen)
  else $error("search found %0b, start since the boundary %0b", search_found, start_seen);

  // The history of starts since lock fills in order and empties at once
  for (genvar lane = 0; lane < CORES; lane++) begin : g_history
    a_history_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && earlier_valid[lane] |-> previous_valid[lane])
    else $error("lane %0d keeps a third start without a second", lane);
  end

  // READS
  // A frame starts only after the one before it has been read completely
  a_one_frame_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) started && start_frame |-> !reading)
  else $error("a frame read started while another was being read");

  a_read_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) started && reading |-> read_index < frame_data)
  else $error("read index %0d past %0d data clocks", read_index, frame_data);

  for (genvar lane = 0; lane < CORES; lane++) begin : g_lane
    a_read_written_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && read_enable[lane] |-> tick && reading
        && {1'b0, read_index} < (WRITTEN_W + 1)'(read_written[lane]))
    else $error("lane %0d read of data clock %0d that it never wrote", lane, read_index);
  end

  // OUTPUT FRAMES
  // Every frame leaves whole, with the data clocks of its own layout
  logic [7:0] beats;
  logic in_frame;
  logic frame_three_core;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats <= '0;
      in_frame <= 1'b0;
      frame_three_core <= 1'b0;
    end else if (out_valid) begin
      in_frame <= 1'b1;
      beats <= out_frame_start ? 8'd1 : beats + 1'b1;
      if (out_frame_start) frame_three_core <= out_three_core;
    end
  end

  a_whole_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && out_valid && out_frame_start && in_frame |->
      int'(beats) == (frame_three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4))
  else $error("output frame of %0d data clocks", beats);

  a_no_beat_past_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && out_valid && !out_frame_start |->
      in_frame && int'(beats) < (frame_three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4))
  else $error("output data clock outside a frame");

  // MISSED FRAMES
  logic frame_missed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_missed <= 1'b0;
    end else if (out_valid && out_frame_start) begin
      frame_missed <= out_frame_missed;
    end
  end

  a_missed_mark_on_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && out_valid && out_frame_missed |-> out_frame_start)
  else $error("missed mark off data clock 0");

  a_missed_frame_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && out_valid && (out_frame_start ? out_frame_missed : frame_missed) |->
      out_lanes_erased && out_soft_zero)
  else $error("a data clock of a missed frame left with a lane unerased");

  // RESYNCHRONIZATION REPORT
  // The interleaver hears of each resynchronization once, after the frame
  // just read has left whole, and nothing follows but the next frame.
  logic report_open;  // reported, the resync pulse not yet seen
  logic after_report;  // reported, no frame start since

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_open  <= 1'b0;
      after_report <= 1'b0;
    end else begin
      report_open <= (report_open || out_resync) && !resync;
      if (out_resync) begin
        after_report <= 1'b1;
      end else if (out_valid && out_frame_start) begin
        after_report <= 1'b0;
      end
    end
  end

  a_report_known :
  assert property (@(posedge clk) started && rst_n |-> !$isunknown(out_resync))
  else $error("resynchronization report is unknown");

  a_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) started && out_resync |-> !report_open)
  else $error("second resynchronization report before the resynchronization");

  a_resync_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && resync |-> report_open || out_resync)
  else $error("resynchronization without a report to the interleaver");

  a_report_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && out_resync && in_frame && !(out_valid && out_frame_start) |->
      int'(beats) + int'(out_valid) == (frame_three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4))
  else $error("resynchronization reported after %0d data clocks of a frame", beats);

  a_nothing_after_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && after_report && out_valid |-> out_frame_start)
  else $error("data clock after a resynchronization report");

endmodule

bind cfec_deskew cfec_deskew_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .tick           (tick),
    .line_valid     (line_valid),
    .lane_write     (|(start_write | data_write)),
    .start_write    (|start_write),
    .search_found   (u_read.search_found),
    .previous_valid (previous_valid),
    .earlier_valid  (u_read.earlier_valid),
    .reading        (u_read.reading),
    .start_frame    (u_read.tick && u_read.s3_valid && !u_read.resync_now),
    .read_index     (8'(u_read.read_index)),
    .frame_data     (8'(u_read.frame_data)),
    .read_enable    (read_enable),
    .read_written   (u_read.read_written),
    .synced         (deskew_synced),
    .resync_decided (u_read.resync_decided),
    .resync_pending (u_read.resync_pending),
    .skew_overflow  (skew_overflow),
    .resync         (resync),
    .frame_boundary (frame_boundary),
    .out_valid      (out.valid),
    .out_frame_start(out.frame_start),
    .out_three_core (out.three_core),
    .out_frame_missed(out.frame_missed),
    .out_lanes_erased(&(out.erased | out.substituted)),
    .out_soft_zero  (out.soft_bits == '0),
    .out_resync     (out.resync)
);
