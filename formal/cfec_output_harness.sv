// Proof harness that feeds the output stage with free beats, resets and backpressure.
module cfec_output_harness
  import cfec_pkg::*;
(
    input logic clk,
    input logic presetn,
    input logic rst_n,

    input logic               beat_valid,
    input logic               beat_first,
    input logic               beat_last,
    input logic [TDATA_W-1:0] beat_data,
    input logic [TKEEP_W-1:0] beat_keep,
    input logic [TUSER_W-1:0] beat_user,
    input logic               upstream_dropped,

    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,
    output logic [TDATA_W-1:0] m_axis_tdata,
    output logic [TKEEP_W-1:0] m_axis_tkeep,
    output logic               m_axis_tlast,
    output logic [TUSER_W-1:0] m_axis_tuser
);

  cfec_axis_if beats ();
  cfec_status_if status ();

  assign beats.tvalid = beat_valid;
  assign beats.tfirst = beat_first;
  assign beats.tlast  = beat_last;
  assign beats.tdata  = beat_data;
  assign beats.tkeep  = beat_keep;
  assign beats.tuser  = beat_user;

  cfec_output_stage u_output_stage (
      .clk             (clk),
      .presetn         (presetn),
      .rst_n           (rst_n),
      .beats           (beats.sink),
      .upstream_dropped(upstream_dropped),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .status          (status.output_stage)
  );

endmodule
