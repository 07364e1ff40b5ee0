// Cover points of the output FIFO limits and the reset rules of the stream.
module cfec_cover_output_stage
  import cfec_pkg::*;
#(
    parameter int HELD_W = 8
) (
    input logic              clk,
    input logic              presetn,
    input logic              rst_n,
    input logic              handled,
    input logic              discard,
    input logic              close_insert,
    input logic              close_pending,
    input logic              awaiting_first,
    input logic              dropping,
    input logic [HELD_W-1:0] held,
    input logic              beat_last,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready
);

  localparam logic [HELD_W-1:0] FULL = HELD_W'(OUT_FIFO_DEPTH);
  localparam logic [HELD_W-1:0] ONE_FREE = HELD_W'(OUT_FIFO_DEPTH - 1);

  logic plain;

  assign plain = handled && !close_insert && !close_pending;

  // FIFO LIMITS
  c_fifo_close_at_one_free :
  cover property (@(posedge clk) presetn && plain && held == ONE_FREE && !beat_last);

  c_fifo_last_at_one_free :
  cover property (@(posedge clk) presetn && plain && held == ONE_FREE && beat_last);

  c_fifo_drop_when_full :
  cover property (@(posedge clk) presetn && plain && held == FULL);

  c_frame_rest_dropped :
  cover property (@(posedge clk) presetn && discard && dropping);

  // RESETS
  c_reset_closing_beat :
  cover property (@(posedge clk) presetn && close_insert);

  c_discard_after_interface_reset :
  cover property (@(posedge clk) presetn && discard && awaiting_first);

  c_beat_held_in_datapath_reset :
  cover property (@(posedge clk) presetn && !rst_n && m_axis_tvalid && !m_axis_tready);

endmodule

bind cfec_output_stage cfec_cover_output_stage #(
    .HELD_W(HELD_W)
) u_cover (
    .clk           (clk),
    .presetn       (presetn),
    .rst_n         (rst_n),
    .handled       (handled),
    .discard       (discard),
    .close_insert  (close_insert),
    .close_pending (close_pending),
    .awaiting_first(awaiting_first),
    .dropping      (dropping),
    .held          (held),
    .beat_last     (beats.tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready)
);
