// Exhaustive syndrome test of one BDD engine against the brute-force reference.
module cfec_bdd_engine_tb;
  timeunit 1ns; timeprecision 1ps;
  import cfec_pkg::*;
  import cfec_gf_pkg::*;

  import "DPI-C" function int engine_ref_init(input int side);
  import "DPI-C" function void engine_ref_decide(
    input  int syndrome,
    output int decoded,
    output int accept,
    output int flips,
    output int first,
    output int second
  );

  localparam int SYNDROMES = 1 << SYND_W;
  localparam int RESET_AT = SYNDROMES / 3;  // syndrome index of the reset in traffic
  localparam int WATCHDOG_CYCLES = 4 * SYNDROMES + 1000;
  localparam int SCRAMBLE = 'h9E37;  // odd, so the visiting order is a permutation

  logic        clk;
  logic        rst_n;
  logic        advance;
  logic        in_valid;
  synd_t       in_syndrome;
  logic        out_valid;
  logic        out_decoded;
  logic        out_accept;
  logic  [1:0] out_flip_valid;
  pos_t  [1:0] out_position;

  cfec_bdd_engine u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .in_valid      (in_valid),
      .in_syndrome   (in_syndrome),
      .out_valid     (out_valid),
      .out_decoded   (out_decoded),
      .out_accept    (out_accept),
      .out_flip_valid(out_flip_valid),
      .out_position  (out_position)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // SCOREBOARD
  // Inputs are recorded per advance edge. After k edges the outputs show the
  // input of edge k-5, and they are compared on every clock, idle or not.
  typedef struct {
    logic  valid;
    synd_t syndrome;
  } record_t;

  record_t history[$];
  int edges;
  int errors;
  int checks;
  int accepted;
  int cycles;
  bit covered[SYNDROMES];

  function automatic void check_outputs(input bit at_edge);
    record_t expected;
    int decoded;
    int accept;
    int flips;
    int first;
    int second;
    logic [1:0] expected_flip_valid;

    if (edges < ENGINE_LATENCY) begin
      if (out_valid !== 1'b0) begin
        errors++;
        $error("out_valid %b before any input could arrive", out_valid);
      end
      return;
    end

    expected = history[edges-ENGINE_LATENCY];
    checks++;
    if (out_valid !== expected.valid) begin
      errors++;
      $error("edge %0d: out_valid %b, expected %b", edges, out_valid, expected.valid);
      return;
    end

    if (!expected.valid) begin
      if ({out_decoded, out_accept, out_flip_valid} !== '0) begin
        errors++;
        $error("edge %0d: flags set without a valid input", edges);
      end
      return;
    end

    engine_ref_decide(int'(expected.syndrome), decoded, accept, flips, first, second);
    expected_flip_valid = (flips == 2) ? 2'b11 : (flips == 1) ? 2'b01 : 2'b00;
    if (out_decoded !== decoded[0] || out_accept !== accept[0]
        || out_flip_valid !== expected_flip_valid
        || (flips >= 1 && out_position[0] !== pos_t'(first))
        || (flips == 2 && out_position[1] !== pos_t'(second))) begin
      errors++;
      if (errors < 20) begin
        $error(
            "syndrome 0x%0h: decoded %b accept %b flips %b positions %0d %0d, expected %0d %0d %b %0d %0d",
            expected.syndrome, out_decoded, out_accept, out_flip_valid, out_position[0],
            out_position[1], decoded, accept, expected_flip_valid, first, second);
      end
    end
    if (at_edge) begin
      if (!covered[expected.syndrome] && accept != 0) accepted++;
      covered[expected.syndrome] = 1'b1;
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: engine test did not finish in %0d cycles", WATCHDOG_CYCLES);
        $fatal(1, "engine test failed: watchdog");
      end
      if (rst_n) begin
        check_outputs(advance);
        if (advance) begin
          history.push_back('{valid: in_valid, syndrome: in_syndrome});
          edges++;
        end
      end
    end
  end

  // STIMULUS
  // Idle clocks carry random inputs that the engine must ignore.
  task automatic drive_idle();
    advance <= 1'b0;
    in_valid <= 1'($urandom);
    in_syndrome <= synd_t'($urandom);
    @(posedge clk);
  endtask

  task automatic drive_slot(input logic valid, input synd_t syndrome, input bit no_gap = 1'b0);
    int gap;
    gap = 0;
    if (!no_gap && $urandom_range(3, 0) == 3) gap = $urandom_range(6, 1);
    repeat (gap) drive_idle();
    advance <= 1'b1;
    in_valid <= valid;
    in_syndrome <= syndrome;
    @(posedge clk);
  endtask

  task automatic apply_reset(input int length);
    rst_n   <= 1'b0;
    advance <= 1'(length % 2);
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    history.delete();
    edges = 0;
  endtask

  initial begin
    int inconsistencies;
    int index;
    bit reset_done;
    void'($urandom(32'h00C0_FEC5));
    errors = 0;
    checks = 0;
    accepted = 0;
    cycles = 0;
    edges = 0;
    reset_done = 1'b0;
    rst_n = 1'b0;
    advance = 1'b0;
    in_valid = 1'b0;
    in_syndrome = '0;

    inconsistencies = engine_ref_init(N);
    if (inconsistencies != 0) begin
      $fatal(1, "reference found %0d inconsistencies between the table and the patterns",
             inconsistencies);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Every syndrome once, with a reset in traffic and a read in the first
    // clock after it. The decodes that the reset cuts off are issued again.
    index = 0;
    while (index < SYNDROMES) begin
      if (index == RESET_AT && !reset_done) begin
        apply_reset(3);
        reset_done = 1'b1;
        index -= ENGINE_LATENCY;
        drive_slot(1'b1, synd_t'(index * SCRAMBLE), 1'b1);
        index++;
      end
      while ($urandom_range(15, 0) == 0) drive_slot(1'b0, synd_t'($urandom));
      drive_slot(1'b1, synd_t'(index * SCRAMBLE));
      index++;
    end
    repeat (ENGINE_LATENCY + 1) drive_slot(1'b0, '0);
    @(posedge clk);

    foreach (covered[syndrome]) begin
      if (!covered[syndrome]) begin
        errors++;
        $error("syndrome 0x%0h was never decoded", syndrome);
        break;
      end
    end
    $display("engine N=%0d: %0d outputs checked, %0d syndromes accepted, %0d errors", N, checks,
             accepted, errors);
    if (errors != 0) $fatal(1, "engine test failed");
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
