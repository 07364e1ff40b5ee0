// Deskew and lane reorder of the four aligned cores.
module cfec_deskew
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    cfec_cfg_if.unit cfg,
    cfec_lane_if.sink lanes[CORES],
    cfec_deskew_if.source out,

    output logic                  deskew_synced,
    output logic                  skew_overflow,  // pulse
    output logic                  resync,         // pulse
    output logic [CORES-1:0]      id_alarm,
    output logic [CORES-1:0][1:0] core_id,        // accepted ID per physical core
    output logic                  frame_boundary  // pulse, read side between frames
);

  localparam int BUFFER_CLOCKS = 128;
  localparam int ADDRESS_W = $clog2(BUFFER_CLOCKS);
  localparam int WORD_W = CORE_BITS * SOFT_W + 2;
  localparam int ERASED_BIT = WORD_W - 2;
  localparam int MISSED_BIT = WORD_W - 1;
  localparam int AGE_W = 9;
  localparam int WRITTEN_W = 8;

  // TIME BASE
  // Every lane forwards the valid input clocks, stopped cores included, so
  // any of them gives the read side its clock count.
  logic [CORES-1:0] line_valid;
  logic tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick <= 1'b0;
    end else begin
      tick <= |line_valid;
    end
  end

  // LANE ENABLES
  // A write side follows the enable that the samples at its input entered
  // with, so the data clocks in flight at a disable are still written.
  localparam int LANE_DEPTH = COMBINER_DEPTH + ALIGNER_DEPTH;

  logic [LANE_DEPTH-1:0][CORES-1:0] enable_line;
  logic [CORES-1:0] lane_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_line <= {LANE_DEPTH{cfg.core_enable}};
    end else begin
      enable_line <= {enable_line[LANE_DEPTH-2:0], cfg.core_enable};
    end
  end

  assign lane_enable = enable_line[LANE_DEPTH-1];

  // The read side takes the samples one register after the write sides, and
  // bounds the core IDs by the count those samples entered with. A lane that
  // holds an ID under an old count drops it by the time that count leaves,
  // also when the unsynchronized timer makes a boundary just after a load.
  logic [CORES-1:0] sample_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_enable <= cfg.core_enable;
    end else begin
      sample_enable <= lane_enable;
    end
  end

  // STOP BEFORE A READ TIME
  // A stopped core leaves lock about 8 clocks after the load, and idle clocks
  // can put that before the read time of the frame decided at the load
  // boundary. Its lane keeps the lock over those idle clocks, so the frame
  // is served the data clocks the lane wrote before it stopped.
  logic read_pending;
  logic [CORES-1:0] stop_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else if (frame_boundary) begin
      read_pending <= 1'b1;
    end else if (tick) begin
      read_pending <= 1'b0;
    end
  end

  assign stop_hold = read_pending && !tick ? ~cfg.core_enable : '0;

  // WRITE SIDES
  logic [CORES-1:0] read_enable;
  logic [CORES-1:0][ADDRESS_W-1:0] read_address;
  logic [CORES-1:0][WORD_W-1:0] read_data;
  logic [CORES-1:0] locked;
  logic [CORES-1:0] core_id_valid;
  logic [CORES-1:0] start_write;
  logic [CORES-1:0] data_write;
  logic [CORES-1:0][15:0] start_count;
  logic [CORES-1:0] newest_valid;
  logic [CORES-1:0] newest_open;
  logic [CORES-1:0][15:0] newest_count;
  logic [CORES-1:0][ADDRESS_W-1:0] newest_address;
  logic [CORES-1:0][AGE_W-1:0] newest_age;
  logic [CORES-1:0][WRITTEN_W-1:0] newest_written;
  logic [CORES-1:0] previous_valid;
  logic [CORES-1:0][15:0] previous_count;
  logic [CORES-1:0][ADDRESS_W-1:0] previous_address;
  logic [CORES-1:0][AGE_W-1:0] previous_age;
  logic [CORES-1:0][WRITTEN_W-1:0] previous_written;

  for (genvar physical = 0; physical < CORES; physical++) begin : g_lane
    assign line_valid[physical] = lanes[physical].line_valid;

    cfec_deskew_lane #(
        .BUFFER_CLOCKS(BUFFER_CLOCKS)
    ) u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .enable          (lane_enable[physical]),
        .tick            (tick),
        .hold            (stop_hold[physical]),
        .lane            (lanes[physical]),
        .read_enable     (read_enable[physical]),
        .read_address    (read_address[physical]),
        .read_data       (read_data[physical]),
        .locked          (locked[physical]),
        .core_id_valid   (core_id_valid[physical]),
        .core_id         (core_id[physical]),
        .start_write     (start_write[physical]),
        .data_write      (data_write[physical]),
        .start_count     (start_count[physical]),
        .newest_valid    (newest_valid[physical]),
        .newest_open     (newest_open[physical]),
        .newest_count    (newest_count[physical]),
        .newest_address  (newest_address[physical]),
        .newest_age      (newest_age[physical]),
        .newest_written  (newest_written[physical]),
        .previous_valid  (previous_valid[physical]),
        .previous_count  (previous_count[physical]),
        .previous_address(previous_address[physical]),
        .previous_age    (previous_age[physical]),
        .previous_written(previous_written[physical])
    );
  end

  // CORE-ID MAP
  logic [CORES-1:0] frame_core_enable;
  logic [CORES-1:0] physical_mapped;
  logic [CORES-1:0] logical_mapped;
  logic [CORES-1:0][1:0] logical_source;

  cfec_deskew_remap u_remap (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_enable    (cfg.core_enable),
      .limit_enable   (frame_core_enable),
      .core_id_valid  (core_id_valid),
      .core_id        (core_id),
      .id_alarm       (id_alarm),
      .physical_mapped(physical_mapped),
      .logical_mapped (logical_mapped),
      .logical_source (logical_source)
  );

  // READ SIDE
  logic read_valid;
  logic read_frame_start;
  logic read_discontinuity;
  logic read_three_core;
  logic [1:0] read_rel_threshold;
  logic read_resync;
  logic [CORES-1:0] read_lane_served;
  logic [CORES-1:0][1:0] read_lane_source;

  cfec_deskew_read #(
      .BUFFER_CLOCKS(BUFFER_CLOCKS)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .tick              (tick),
      .modulation        (cfg.modulation),
      .three_core        (cfg.three_core),
      .rel_threshold     (cfg.rel_threshold),
      .core_enable       (sample_enable),
      .read_margin       (cfg.read_margin),
      .lost_frames       (cfg.lost_frames),
      .resync_request    (cfg.resync_request),
      .locked            (locked),
      .start_write       (start_write),
      .data_write        (data_write),
      .start_count       (start_count),
      .newest_valid      (newest_valid),
      .newest_open       (newest_open),
      .newest_count      (newest_count),
      .newest_address    (newest_address),
      .newest_age        (newest_age),
      .newest_written    (newest_written),
      .previous_valid    (previous_valid),
      .previous_count    (previous_count),
      .previous_address  (previous_address),
      .previous_age      (previous_age),
      .previous_written  (previous_written),
      .physical_mapped   (physical_mapped),
      .logical_mapped    (logical_mapped),
      .logical_source    (logical_source),
      .read_enable       (read_enable),
      .read_address      (read_address),
      .read_valid        (read_valid),
      .read_frame_start  (read_frame_start),
      .read_discontinuity(read_discontinuity),
      .read_three_core   (read_three_core),
      .read_rel_threshold(read_rel_threshold),
      .read_lane_served  (read_lane_served),
      .read_lane_source  (read_lane_source),
      .synced            (deskew_synced),
      .skew_overflow     (skew_overflow),
      .resync            (resync),
      .resync_decided    (read_resync),
      .frame_boundary    (frame_boundary),
      .frame_core_enable (frame_core_enable)
  );

  // OUTPUT
  // The buffer word arrives one clock after its read, so the lane choice
  // travels one register behind it
  logic data_valid;
  logic data_frame_start;
  logic data_discontinuity;
  logic data_three_core;
  logic [1:0] data_rel_threshold;
  logic [CORES-1:0] data_served;
  logic [CORES-1:0][1:0] data_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_frame_start <= 1'b0;
      data_discontinuity <= 1'b0;
      data_three_core <= 1'b0;
      data_rel_threshold <= 2'd3;
      data_served <= '0;
      data_source <= '0;
    end else begin
      data_valid <= read_valid;
      if (read_valid) begin
        data_frame_start <= read_frame_start;
        data_discontinuity <= read_frame_start && read_discontinuity;
        data_three_core <= read_three_core;
        data_rel_threshold <= read_rel_threshold;
        data_served <= read_lane_served;
        data_source <= read_lane_source;
      end
    end
  end

  // MISSED FRAME
  // Judged on data clock 0 and held for the frame, because a lane that
  // unlocks inside the frame stops serving it.
  logic [CORES-1:0] lane_missed;
  logic start_missed;
  logic frame_missed;
  logic frame_erased;

  always_comb begin
    for (int lane = 0; lane < CORES; lane++) begin
      lane_missed[lane] = read_data[data_source[lane]][MISSED_BIT];
    end
  end

  assign start_missed = |data_served && (lane_missed & data_served) == data_served;
  assign frame_erased = data_frame_start ? start_missed : frame_missed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_missed <= 1'b0;
    end else if (data_valid && data_frame_start) begin
      frame_missed <= start_missed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
      out.resync <= 1'b0;
      out.frame_start <= 1'b0;
      out.discontinuity <= 1'b0;
      out.frame_missed <= 1'b0;
      out.three_core <= 1'b0;
      out.rel_threshold <= 2'd3;
      out.erased <= '0;
      out.substituted <= '0;
    end else begin
      out.valid  <= data_valid;
      out.resync <= read_resync;
      if (data_valid) begin
        out.frame_start <= data_frame_start;
        out.discontinuity <= data_discontinuity;
        out.frame_missed <= data_frame_start && start_missed;
        out.three_core <= data_three_core;
        out.rel_threshold <= data_rel_threshold;
        for (int lane = 0; lane < CORES; lane++) begin
          out.erased[lane] <= data_served[lane]
              && (read_data[data_source[lane]][ERASED_BIT] || frame_erased);
          out.substituted[lane] <= !data_served[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      for (int lane = 0; lane < CORES; lane++) begin
        out.soft_bits[lane] <= data_served[lane] && !frame_erased ?
            read_data[data_source[lane]][ERASED_BIT-1:0] : '0;
      end
    end
  end

endmodule
