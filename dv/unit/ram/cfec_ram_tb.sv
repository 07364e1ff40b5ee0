// Testbench of the RAM wrappers and the clock gate.
module cfec_ram_tb;

  localparam int CYCLES = 4000;
  localparam int WATCHDOG_CYCLES = CYCLES + 100;
  localparam int UNITS = 8;

  logic             clk;
  logic [UNITS-1:0] done;
  int               errors[UNITS];
  int               checks[UNITS];

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // FLOPS, DEPTH AND WIDTH TILING
  cfec_ram_1p_exerciser #(
      .DEPTH (16),
      .WIDTH (8),
      .CYCLES(CYCLES)
  ) u_1p_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  cfec_ram_1p_exerciser #(
      .DEPTH (100),
      .WIDTH (300),
      .CYCLES(CYCLES)
  ) u_1p_wide (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  cfec_ram_1p_exerciser #(
      .DEPTH (512),
      .WIDTH (64),
      .CYCLES(CYCLES)
  ) u_1p_deep (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  cfec_ram_1r1w_exerciser #(
      .DEPTH (8),
      .WIDTH (16),
      .CYCLES(CYCLES)
  ) u_1r1w_small (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  cfec_ram_1r1w_exerciser #(
      .DEPTH (200),
      .WIDTH (50),
      .CYCLES(CYCLES)
  ) u_1r1w_deep (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  cfec_ram_1r1w_exerciser #(
      .DEPTH (96),
      .WIDTH (100),
      .CYCLES(CYCLES)
  ) u_1r1w_wide (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  cfec_ram_1p_exerciser #(
      .DEPTH (64),
      .WIDTH (256),
      .CYCLES(CYCLES)
  ) u_1p_macro (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  cfec_clock_gate_exerciser #(
      .CYCLES(CYCLES)
  ) u_clock_gate (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  // RESULT
  initial begin
    int total_errors;
    wait (&done);
    total_errors = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      total_errors += errors[unit];
      if (checks[unit] < CYCLES / 8) begin
        total_errors++;
        $error("unit %0d made only %0d checks", unit, checks[unit]);
      end
    end
    if (total_errors != 0) $fatal(1, "FAIL: %0d errors", total_errors);
    $display("PASS");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
