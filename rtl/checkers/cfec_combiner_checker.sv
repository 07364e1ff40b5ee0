// Assertions bound into every combiner.
module cfec_combiner_checker
  import cfec_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic  [LANES*SAMPLE_W-1:0] in_i,
    input logic  [LANES*SAMPLE_W-1:0] in_q,
    input logic                       in_qam,
    input logic                       core_enabled,
    input logic                       clock_enable,
    input logic                       gated_clk,
    input logic                       soft_valid,
    input logic                       soft_line_valid,
    input logic                       soft_erased,
    input soft_t [     CORE_BITS-1:0] soft_bits
);

  localparam int LATENCY = COMBINER_DEPTH;

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // FIXED LATENCY
  // Every sample taken leaves exactly LATENCY clocks later, unless a reset
  // comes first
  logic [LATENCY-1:0] taken = '0;

  always @(posedge clk) begin
    taken <= rst_n ? {taken[LATENCY-2:0], in_valid && core_enabled} : '0;
  end

  a_fixed_latency :
  assert property (@(posedge clk) started |-> soft_valid == taken[LATENCY-1])
  else
    $error(
        "combiner output valid %0b, but a sample %0s taken %0d clocks earlier",
        soft_valid,
        taken[LATENCY-1] ? "was" : "was not",
        LATENCY
    );

  // The line valid has the same latency and runs while the core is stopped
  logic [LATENCY-1:0] line_taken = '0;

  always @(posedge clk) begin
    line_taken <= rst_n ? {line_taken[LATENCY-2:0], in_valid} : '0;
  end

  a_line_latency :
  assert property (@(posedge clk) started |-> soft_line_valid == line_taken[LATENCY-1])
  else $error("combiner line valid %0b does not follow in_valid", soft_line_valid);

  a_data_on_line_valid :
  assert property (@(posedge clk) started && soft_valid |-> soft_line_valid)
  else $error("a soft-bit word left outside a valid input clock");

  // OUTPUT
  a_valid_known :
  assert property (@(posedge clk) started && rst_n |-> !$isunknown(soft_valid))
  else $error("combiner output valid is unknown");

  a_erased_word_zero :
  assert property (@(posedge clk) started && soft_valid && soft_erased |-> soft_bits == '0)
  else $error("an erased word carries soft bits");

  a_stopped_quiet :
  assert property (@(posedge clk) started && rst_n && !clock_enable |-> !soft_valid)
  else $error("a stopped combiner holds a valid word");

  // SILENT WORDS
  // A word taken with every symbol-lane value below SILENT_EDGE in magnitude
  // leaves erased, whatever the quantizer set holds.
  function automatic bit loud(input logic [SAMPLE_W-1:0] sample);
    int value;
    value = int'($signed(sample));
    return value >= SILENT_EDGE || value <= -SILENT_EDGE;
  endfunction

  logic               port_silent;
  logic [LATENCY-1:0] silent_before = '0;

  always_comb begin
    port_silent = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!in_qam || lane % LANES_PER_POL < LANES_PER_POL / 2) begin
        if (loud(in_i[lane*SAMPLE_W+:SAMPLE_W]) || loud(in_q[lane*SAMPLE_W+:SAMPLE_W])) begin
          port_silent = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    silent_before <= {silent_before[LATENCY-2:0], port_silent};
  end

  a_silent_word_erased :
  assert property (@(posedge clk) started && soft_valid && silent_before[LATENCY-1] |-> soft_erased)
  else $error("a silent word left with its erasure clear");

  // GATED CLOCK EDGES
  // The rule of a stopped core, counted edge by edge: the gated clock runs
  // while the core is enabled and for the LATENCY clocks that the samples of
  // its last enabled clock take to leave, and then stops. The clocks of a
  // reset and the LATENCY after it are not counted.
  logic   [LATENCY-1:0] enabled_before = '0;
  logic   [LATENCY-1:0] reset_before = '1;
  logic                 edge_expected = 1'b0;
  logic                 edge_counted = 1'b0;
  longint               gated_edges = 0;
  longint               gated_edges_before = 0;

  always @(posedge gated_clk) begin
    gated_edges <= gated_edges + 1;
  end

  always @(posedge clk) begin
    enabled_before <= {enabled_before[LATENCY-2:0], core_enabled};
    reset_before   <= {reset_before[LATENCY-2:0], !rst_n};
    edge_expected  <= core_enabled || enabled_before != '0;
    edge_counted   <= started && rst_n && reset_before == '0;
  end

  always @(negedge clk) begin
    gated_edges_before <= gated_edges;
    if (edge_counted) begin
      a_gated_edges :
      assert (gated_edges - gated_edges_before == longint'(edge_expected))
      else
        $error(
            "combiner gated clock gave %0d edges in a clock where the core rule expects %0d",
            gated_edges - gated_edges_before,
            edge_expected
        );
    end
  end

endmodule

bind cfec_combiner cfec_combiner_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_i           (in_i),
    .in_q           (in_q),
    .in_qam         (cfg.modulation == MOD_16QAM),
    .core_enabled   (core_enabled),
    .clock_enable   (clock_enable),
    .gated_clk      (gated_clk),
    .soft_valid     (soft_out.valid),
    .soft_line_valid(soft_out.line_valid),
    .soft_erased    (soft_out.erased),
    .soft_bits      (soft_out.soft_bits)
);
