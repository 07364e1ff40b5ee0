// Assertions bound into the cross-core interleaver.
module cfec_interleaver_checker
  import cfec_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_frame_start,
    input logic       in_three_core,
    input logic       in_frame,
    input logic       three_core_frame,
    input logic [7:0] data_clock,
    input logic       fill_valid,
    input logic [3:0] fill_write_index,
    input logic       fill_block_start,
    input logic       fill_frame_start,
    input logic       fill_three_core,
    input logic       fill_frame_missed,
    input logic       fill_flush
);

  localparam int WRITES_PER_FRAME = BLOCKS_PER_FRAME * WRITES_PER_BLOCK;

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // INPUT FRAMES
  a_layout_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && in_valid && in_frame && !in_frame_start |-> in_three_core == three_core_frame)
  else $error("frame layout changed inside a frame");

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && in_valid && in_frame && !in_frame_start |->
      int'(data_clock) < (three_core_frame ? DATA_CLOCKS_3 : DATA_CLOCKS_4) - 1)
  else $error("data clock beyond the frame");

  // ROW WRITES
  // Writes of a frame are numbered 0 to 95 without a gap
  logic [7:0] writes;
  logic in_output_frame;
  logic output_three_core;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes <= '0;
      in_output_frame <= 1'b0;
      output_three_core <= 1'b0;
    end else if (fill_valid) begin
      writes <= fill_frame_start ? 8'd1 : writes + 1'b1;
      in_output_frame <= 1'b1;
      if (fill_frame_start) output_three_core <= fill_three_core;
    end
  end

  a_fill_known :
  assert property (@(posedge clk) started && rst_n |-> !$isunknown(fill_valid))
  else $error("fill valid is unknown");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && fill_valid && !fill_frame_start |->
      in_output_frame && writes < 8'(WRITES_PER_FRAME) && fill_write_index == writes[3:0])
  else $error("write %0d out of order after %0d writes", fill_write_index, writes);

  a_whole_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && fill_valid && fill_frame_start && in_output_frame |->
      writes == 8'(WRITES_PER_FRAME))
  else $error("frame of %0d writes", writes);

  a_missed_mark_on_first_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && fill_valid && fill_frame_missed |-> fill_frame_start)
  else $error("missed mark on write %0d of a frame", writes);

  a_frame_core_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && fill_valid && !fill_frame_start && in_output_frame |->
      fill_three_core == output_three_core)
  else $error("core count changed inside an output frame");

  // FLUSH
  // The strobe follows a whole frame, once, and never comes with a write
  logic flushed;

  always_ff @(posedge clk) begin
    if (!rst_n || fill_valid) begin
      flushed <= 1'b0;
    end else if (fill_flush) begin
      flushed <= 1'b1;
    end
  end

  a_flush_known :
  assert property (@(posedge clk) started && rst_n |-> !$isunknown(fill_flush))
  else $error("flush strobe is unknown");

  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) started && fill_flush |-> !fill_valid)
  else $error("flush strobe with a row write");

  a_flush_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && fill_flush |-> in_output_frame && writes == 8'(WRITES_PER_FRAME) && !flushed)
  else $error("flush strobe after %0d writes of a frame", writes);

  a_block_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && fill_valid |-> fill_block_start == (fill_write_index == 4'd0))
  else $error("block start on write %0d", fill_write_index);

endmodule

bind cfec_interleaver cfec_interleaver_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in.valid),
    .in_frame_start  (in.frame_start),
    .in_three_core   (in.three_core),
    .in_frame        (in_frame),
    .three_core_frame(three_core_frame),
    .data_clock      (8'(data_clock)),
    .fill_valid      (fill.valid),
    .fill_write_index(fill.write_index),
    .fill_block_start(fill.block_start),
    .fill_frame_start(fill.frame_start),
    .fill_three_core (fill.three_core),
    .fill_frame_missed(fill.frame_missed),
    .fill_flush      (fill.flush)
);
