// Assertions bound into the output stage.
module cfec_output_stage_checker
  import cfec_pkg::*;
#(
    parameter  int DEPTH  = OUT_FIFO_DEPTH,
    localparam int HELD_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               presetn,
    input logic               m_axis_tvalid,
    input logic               m_axis_tready,
    input logic [TDATA_W-1:0] m_axis_tdata,
    input logic [TKEEP_W-1:0] m_axis_tkeep,
    input logic               m_axis_tlast,
    input logic [TUSER_W-1:0] m_axis_tuser,
    input logic [ HELD_W-1:0] held,
    input logic [ HELD_W-1:0] stored,
    input logic               write,
    input logic               read,
    input logic               pop,
    input logic               read_returning,
    input logic               skid_valid,
    input logic               out_free,
    input logic               handled,
    input logic               close_pending,
    input logic               open_frame,
    input logic               beat_first,
    input logic [TKEEP_W-1:0] beat_keep,
    input logic               beat_valid
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // STREAM PORT
  a_beat_held :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("stream beat changed or withdrew before it was accepted");

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!started) !presetn |=> !m_axis_tvalid)
  else $error("tvalid high after a clock of presetn");

  a_truncation_is_last :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    m_axis_tvalid && m_axis_tuser[TUSER_TRUNCATED] |-> m_axis_tlast)
  else $error("truncation flag without tlast");

  a_control_known :
  assert property (@(posedge clk) disable iff (!started || !presetn) !$isunknown(
      {m_axis_tvalid, write, read, held, stored}
  ))
  else $error("output stage control unknown");

  // FIFO
  a_never_over :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    held <= HELD_W'(DEPTH) && (!write || held != HELD_W'(DEPTH)))
  else $error("output FIFO written while full");

  a_never_under :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    (!pop || held != '0) && (!read || stored != '0) && stored <= held)
  else $error("output FIFO read while empty");

  a_skid_room :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    read_returning && !out_free |-> !skid_valid)
  else $error("returning read finds the skid register full");

  // FRAMES
  // A beat inside a frame that is being written always finds room, because
  // the occupancy grows by one a clock and the beat before it was taken.
  a_mid_frame_room :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    handled && !beat_first |-> held != HELD_W'(DEPTH))
  else $error("beat inside a frame found the FIFO full");

  a_frame_closed_before_next :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    handled && beat_first && !close_pending |-> !open_frame)
  else $error("a frame started while the one before it was still open");

  a_keep_shape :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    beat_valid |-> beat_keep == '1 || beat_keep[0])
  else $error("deframer beat with no valid bytes");

endmodule

bind cfec_output_stage cfec_output_stage_checker u_checker (
    .clk           (clk),
    .presetn       (presetn),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .held          (held),
    .stored        (stored),
    .write         (write),
    .read          (read),
    .pop           (pop),
    .read_returning(read_returning),
    .skid_valid    (skid_valid),
    .out_free      (out_free),
    .handled       (handled),
    .close_pending (close_pending),
    .open_frame    (open_frame),
    .beat_first    (beats.tfirst),
    .beat_keep     (beats.tkeep),
    .beat_valid    (beats.tvalid)
);
