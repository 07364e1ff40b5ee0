// Write side of one physical lane of the deskew, with its buffer and frame-start bookkeeping.
module cfec_deskew_lane
  import cfec_pkg::*;
#(
    parameter  int BUFFER_CLOCKS = 128,
    localparam int ADDRESS_W     = $clog2(BUFFER_CLOCKS),
    localparam int WORD_W        = CORE_BITS * SOFT_W + 2,
    localparam int AGE_W         = 9,
    localparam int WRITTEN_W     = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,  // CORE_EN bit of this physical core
    input logic tick,    // valid input clock at the lane inputs, registered like them
    input logic hold,    // keep the lock of a stopped core until the read time

    cfec_lane_if.sink lane,

    // Buffer read port
    input  logic                 read_enable,
    input  logic [ADDRESS_W-1:0] read_address,
    output logic [   WORD_W-1:0] read_data,

    // Lane state
    output logic        locked,         // locked, enabled and with a known frame count
    output logic        core_id_valid,
    output logic [ 1:0] core_id,
    output logic        start_write,    // data clock 0 written in this clock
    output logic        data_write,     // any later data clock written in this clock
    output logic [15:0] start_count,    // frame count of the start being written

    // Latest frame start
    output logic                 newest_valid,
    output logic                 newest_open,     // its frame is still being written
    output logic [         15:0] newest_count,
    output logic [ADDRESS_W-1:0] newest_address,
    output logic [    AGE_W-1:0] newest_age,
    output logic [WRITTEN_W-1:0] newest_written,

    // Frame start before it
    output logic                 previous_valid,
    output logic [         15:0] previous_count,
    output logic [ADDRESS_W-1:0] previous_address,
    output logic [    AGE_W-1:0] previous_age,
    output logic [WRITTEN_W-1:0] previous_written
);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [WRITTEN_W-1:0] WRITTEN_MAX = '1;

  // INPUT REGISTER
  soft_t [CORE_BITS-1:0] soft_bits;
  logic erased;
  logic missed;
  logic valid;
  logic frame_start;
  logic [ADDRESS_W-1:0] write_address;

  always_ff @(posedge clk) begin
    if (lane.valid && enable) begin
      soft_bits <= lane.soft_bits;
      erased <= lane.erased;
      missed <= lane.missed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
      frame_start <= 1'b0;
      start_count <= '0;
      locked <= 1'b0;
      core_id_valid <= 1'b0;
      core_id <= '0;
    end else begin
      valid <= lane.valid && enable;
      frame_start <= lane.valid && enable && lane.frame_start;
      if (lane.valid && lane.frame_start) begin
        start_count <= lane.frame_count;
      end
      if (!hold) begin
        locked <= lane.locked && lane.count_valid && enable;
      end
      core_id_valid <= lane.core_id_valid && lane.locked && lane.count_valid && enable;
      core_id <= lane.core_id;
    end
  end

  assign start_write = frame_start && locked;
  assign data_write  = valid && !frame_start && locked;

  // BUFFER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_address <= '0;
    end else if (valid) begin
      write_address <= write_address + 1'b1;
    end
  end

  cfec_ram_1r1w #(
      .DEPTH(BUFFER_CLOCKS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (valid),
      .write_address(write_address),
      .write_data   ({missed, erased, soft_bits})
  );

  // FRAME STARTS
  // An age is the number of valid clocks since the start was written,
  // counting the clock of the write, and saturates.
  function automatic logic [AGE_W-1:0] aged(input logic [AGE_W-1:0] age);
    return age == AGE_MAX ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || !locked) begin
      newest_valid <= 1'b0;
      newest_open <= 1'b0;
      newest_count <= '0;
      newest_address <= '0;
      newest_age <= '0;
      newest_written <= '0;
      previous_valid <= 1'b0;
      previous_count <= '0;
      previous_address <= '0;
      previous_age <= '0;
      previous_written <= '0;
    end else if (start_write) begin
      newest_valid <= 1'b1;
      newest_open <= 1'b1;
      newest_count <= start_count;
      newest_address <= write_address;
      newest_age <= AGE_W'(1);
      newest_written <= WRITTEN_W'(1);
      previous_valid <= newest_valid;
      previous_count <= newest_count;
      previous_address <= newest_address;
      previous_age <= aged(newest_age);
      previous_written <= newest_written;
    end else if (tick) begin
      newest_age   <= aged(newest_age);
      previous_age <= aged(previous_age);
      if (data_write && newest_open && newest_written != WRITTEN_MAX) begin
        newest_written <= newest_written + 1'b1;
      end
    end
  end

endmodule
