// Assertions bound into the deframer.
module cfec_deframer_checker
  import cfec_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       drain_valid,
    input logic [3:0] drain_row_group,
    input logic       block_valid,
    input logic       beat_valid,
    input logic       beat_ready,
    input logic       beat_last,
    input logic       beat_closing,
    input logic       flush,
    input logic       packed_valid,
    input logic       packed_close,
    input logic       packed_crosses
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // DRAIN ORDER
  logic [3:0] expected_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_group <= '0;
    end else if (drain_valid) begin
      expected_group <= drain_row_group + 4'd1;
    end
  end

  a_groups_in_order :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    drain_valid |-> drain_row_group == expected_group)
  else $error("drain row group %0d arrived, %0d expected", drain_row_group, expected_group);

  a_descriptor_with_first_group :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    drain_valid && drain_row_group == '0 |-> block_valid)
  else $error("first row group of a block without its descriptor");

  // BEATS
  a_never_waits :
  assert property (@(posedge clk) disable iff (!started || !rst_n) beat_valid |-> beat_ready)
  else $error("output stage refused a deframer beat");

  a_closing_is_last :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    beat_valid && beat_closing |-> beat_last)
  else $error("closing beat without tlast");

  // Held bits leave in a clock in which the arriving group fills no beat
  a_one_beat_per_clock :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    flush || (packed_valid && packed_close) |-> !(packed_valid && packed_crosses))
  else $error("two beats due in one clock");

  a_flush_not_close :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    flush |-> !(packed_valid && packed_close))
  else $error("frame flush and frame close in one clock");

endmodule

bind cfec_deframer cfec_deframer_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .drain_valid    (drain.valid),
    .drain_row_group(drain.row_group),
    .block_valid    (block.valid),
    .beat_valid     (beats.tvalid),
    .beat_ready     (beats.tready),
    .beat_last      (beats.tlast),
    .beat_closing   (beats.tuser[cfec_pkg::TUSER_TRUNCATED]),
    .flush          (flush),
    .packed_valid   (packed_valid),
    .packed_close   (packed_close),
    .packed_crosses (packed_crosses)
);
