// Max-log demapper and 3-bit quantizer of one core.
module cfec_combiner
  import cfec_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    core_enable,
    input logic                                    in_valid,
    input logic               [LANES*SAMPLE_W-1:0] in_i,
    input logic               [LANES*SAMPLE_W-1:0] in_q,
          cfec_quant_if.sink                       quant,
          cfec_cfg_if.unit                         cfg,
          cfec_soft_if.source                      soft_out
);

  localparam int QAM_LANES = LANES_PER_POL / 2;  // symbol lanes per polarization in 16QAM
  localparam int AMPLITUDE_W = SAMPLE_W;  // |y| reaches 128
  localparam int DISTANCE_W = SAMPLE_W - 1;  // ||y| - 64| reaches 64
  localparam int COMPONENTS = 2;  // I and Q
  localparam int DRAIN_W = $clog2(COMBINER_DEPTH + 1);
  localparam logic [AMPLITUDE_W-1:0] INNER_EDGE = AMPLITUDE_W'(64);

  typedef logic [POLS-1:0][LANES_PER_POL-1:0][COMPONENTS-1:0][SAMPLE_W-1:0] sample_set_t;

  // CLOCK GATE
  // A disabled core keeps its clock until the samples taken before the
  // disable have left, so every sample taken is delivered.
  logic               core_enabled;
  logic               clock_enable;
  logic [DRAIN_W-1:0] drain_count;
  logic               gated_clk;

  assign core_enabled = core_enable;
  assign clock_enable = core_enabled || drain_count != '0 || !rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n || core_enabled) begin
      drain_count <= DRAIN_W'(COMBINER_DEPTH);
    end else if (drain_count != '0) begin
      drain_count <= drain_count - 1'b1;
    end
  end

  cfec_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (clock_enable),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  // CAPTURE
  // The ports are registered on the free-running clock, because the gated
  // clock arrives too late for hold on a path straight from a port. A stopped
  // core loads nothing here, so these registers are clocked but hold still.
  sample_set_t in_samples;
  sample_set_t capture_samples;
  logic        capture_valid;
  logic        capture_qam;
  logic        capture_three_core;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_in_pol
    for (genvar lane = 0; lane < LANES_PER_POL; lane++) begin : g_in_lane
      localparam int PORT_LANE = pol * LANES_PER_POL + lane;
      assign in_samples[pol][lane][0] = in_i[PORT_LANE*SAMPLE_W+:SAMPLE_W];
      assign in_samples[pol][lane][1] = in_q[PORT_LANE*SAMPLE_W+:SAMPLE_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= in_valid && core_enabled;
    end
  end

  always_ff @(posedge clk) begin
    if (core_enabled) begin
      capture_samples    <= in_samples;
      capture_qam        <= cfg.modulation == MOD_16QAM;
      capture_three_core <= cfg.three_core;
    end
  end

  // AMPLITUDES
  logic [POLS-1:0][LANES_PER_POL-1:0][COMPONENTS-1:0]                  compare_sign;
  logic [POLS-1:0][LANES_PER_POL-1:0][COMPONENTS-1:0][AMPLITUDE_W-1:0] compare_amplitude;
  logic [POLS-1:0][    QAM_LANES-1:0][COMPONENTS-1:0][ DISTANCE_W-1:0] compare_distance;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES_PER_POL; lane++) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          logic [SAMPLE_W-1:0] sample;
          sample = capture_samples[pol][lane][component];
          compare_sign[pol][lane][component] = sample[SAMPLE_W-1];
          compare_amplitude[pol][lane][component] = sample[SAMPLE_W-1] ?
              AMPLITUDE_W'(-sample) : AMPLITUDE_W'(sample);
        end
      end
      for (int lane = 0; lane < QAM_LANES; lane++) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          logic [AMPLITUDE_W-1:0] amplitude;
          amplitude = compare_amplitude[pol][lane][component];
          compare_distance[pol][lane][component] = DISTANCE_W'(amplitude >= INNER_EDGE ?
              amplitude - INNER_EDGE : INNER_EDGE - amplitude);
        end
      end
    end
  end

  // QUANTIZER
  function automatic logic [MAG_W-1:0] magnitude(
      input logic [AMPLITUDE_W-1:0] amplitude,
      input logic [THRESHOLDS-1:0][THRESHOLD_W-1:0] thresholds);
    logic [MAG_W-1:0] count;
    count = '0;
    for (int level = 0; level < THRESHOLDS; level++) begin
      count = count + MAG_W'(amplitude >= AMPLITUDE_W'(thresholds[level]));
    end
    return count;
  endfunction

  soft_t [CORE_BITS-1:0] qpsk_bits;
  soft_t [CORE_BITS-1:0] qam_bits;

  always_comb begin
    qam_bits = '0;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES_PER_POL; lane++) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          qpsk_bits[pol*TRIB_BITS+COMPONENTS*lane+component] = {
            compare_sign[pol][lane][component],
            magnitude(compare_amplitude[pol][lane][component], quant.qpsk_threshold[pol])
          };
        end
      end
      for (int lane = 0; lane < QAM_LANES; lane++) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          logic [AMPLITUDE_W-1:0] amplitude;
          amplitude = compare_amplitude[pol][lane][component];
          qam_bits[pol*TRIB_BITS+4*lane+2*component] = {
            compare_sign[pol][lane][component], magnitude(amplitude, quant.qam_sign_threshold[pol])
          };
          qam_bits[pol*TRIB_BITS+4*lane+2*component+1] = {
            amplitude >= INNER_EDGE,
            magnitude(
              AMPLITUDE_W'(compare_distance[pol][lane][component]), quant.qam_outer_threshold[pol]
            )
          };
        end
      end
    end
  end

  // SILENCE
  // Each sample is compared as it was captured, to keep the negation of the
  // amplitudes off the path into the erasure register.
  function automatic logic quiet(input logic signed [SAMPLE_W-1:0] sample);
    return sample > -SAMPLE_W'(SILENT_EDGE) && sample < SAMPLE_W'(SILENT_EDGE);
  endfunction

  logic [POLS-1:0][LANES_PER_POL-1:0][COMPONENTS-1:0] sample_quiet;
  logic [POLS-1:0]                                    qam_lanes_quiet;
  logic [POLS-1:0]                                    upper_lanes_quiet;
  logic                                               capture_silent;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES_PER_POL; lane++) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          sample_quiet[pol][lane][component] = quiet(capture_samples[pol][lane][component]);
        end
      end
      qam_lanes_quiet[pol]   = &sample_quiet[pol][QAM_LANES-1:0];
      upper_lanes_quiet[pol] = &sample_quiet[pol][LANES_PER_POL-1:QAM_LANES];
    end
  end

  assign capture_silent = &qam_lanes_quiet && (capture_qam || &upper_lanes_quiet);

  // OUTPUT
  // The tracker loads the thresholds of a group in the clock of its strobe,
  // so the samples of that clock meet them here, one clock after capture.
  soft_t [CORE_BITS-1:0] quantized_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_out.valid <= 1'b0;
    end else begin
      soft_out.valid <= capture_valid;
    end
  end

  always_ff @(posedge gated_clk) begin
    quantized_bits <= capture_qam ? qam_bits : qpsk_bits;
  end

  // The erasure is applied after the register, to keep the tracker's erase
  // off a direct path into a gated register.
  always_ff @(posedge clk) begin
    if (clock_enable) begin
      soft_out.erased <= quant.erase || capture_silent;
    end
  end

  assign soft_out.soft_bits = soft_out.erased ? '0 : quantized_bits;

  // LINE VALID
  // Every valid input clock is passed on the free-running clock, one stage for
  // each sample stage, so the deskew keeps its time base while this core is stopped.
  logic [COMBINER_DEPTH-1:0] line_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[COMBINER_DEPTH-2:0], in_valid};
    end
  end

  assign soft_out.line_valid = line_valid[COMBINER_DEPTH-1];

  // The aligner follows a settings change with the first word taken under it
  always_ff @(posedge gated_clk) begin
    soft_out.modulation <= capture_qam ? MOD_16QAM : MOD_QPSK;
    soft_out.three_core <= capture_three_core;
  end

endmodule
