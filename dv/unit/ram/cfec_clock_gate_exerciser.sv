// Random enables on the clock gate, counting gated pulses against the enables.
module cfec_clock_gate_exerciser #(
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  logic enable;
  logic test_enable;
  logic gated_clk;
  int   expected_pulses;
  int   pulses;
  int   low_phase_rises;

  cfec_clock_gate u_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

  // PULSE COUNT
  initial begin
    pulses = 0;
    low_phase_rises = 0;
    expected_pulses = 0;
  end

  always @(posedge gated_clk) begin
    pulses <= pulses + 1;
    if (!clk) low_phase_rises <= low_phase_rises + 1;
  end

  always @(posedge clk) begin
    if (enable || test_enable) expected_pulses <= expected_pulses + 1;
  end

  // STIMULUS AND CHECK
  // Enables move early or late in both phases. A move in the high phase must
  // not change the pulse in progress.
  initial begin
    int last_pulses;
    int last_expected_pulses;

    done = 1'b0;
    errors = 0;
    checks = 0;
    enable = 1'b0;
    test_enable = 1'b0;

    last_pulses = 0;
    last_expected_pulses = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if ($urandom_range(1) == 0) #0.2ns;
      else #0.9ns;
      if ($urandom_range(3) == 0) enable = $urandom_range(1) == 1;

      @(negedge clk);
      checks++;
      if (pulses - last_pulses != expected_pulses - last_expected_pulses) begin
        errors++;
        $error("clock gate gave %0d pulses in cycle %0d, expected %0d", pulses - last_pulses,
               cycle, expected_pulses - last_expected_pulses);
      end
      last_pulses = pulses;
      last_expected_pulses = expected_pulses;
      if ($urandom_range(1) == 0) #0.2ns;
      else #0.9ns;
      if ($urandom_range(1) == 0) enable = $urandom_range(1) == 1;
      test_enable = $urandom_range(15) == 0;
    end

    @(negedge clk);
    enable = 1'b0;
    test_enable = 1'b0;
    if (low_phase_rises != 0) begin
      errors++;
      $error("gated clock rose %0d times while the clock was low", low_phase_rises);
    end
    done = 1'b1;
  end

endmodule
