module cfec_arbiter_budget_tb;
  import cfec_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int COUNT_W = $clog2(COMMIT_BUDGET + 1);
  localparam int VECTORS = 50000;

  typedef logic [COUNT_W-1:0] count_t;

  logic [ENGINE_LANES-1:0] eligible;
  count_t [ENGINE_LANES-1:0] row_needs;
  count_t [ENGINE_LANES-1:0] column_needs;
  logic [ENGINE_LANES-1:0] admitted;
  count_t [ENGINE_LANES-1:0] row_before;
  count_t [ENGINE_LANES-1:0] column_before;

  cfec_arbiter_budget u_dut (
      .eligible     (eligible),
      .row_needs    (row_needs),
      .column_needs (column_needs),
      .admitted     (admitted),
      .row_before   (row_before),
      .column_before(column_before)
  );

  int errors;
  int drops_at[ENGINE_LANES];

  function automatic void fail(string text);
    errors++;
    if (errors < 30) $display("%t ERROR: %s", $time, text);
  endfunction

  // STIMULUS
  // A decode flips at most two bits, split between the parts in one of six ways.
  // The load changes every thousand vectors, from light to a bank that asks for
  // well over both budgets.
  task automatic draw(int eligible_percent, int pair_percent);
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      int flips;
      int row_flips;
      eligible[lane] = $urandom_range(99) < eligible_percent;
      flips = $urandom_range(99) < pair_percent ? 2 : $urandom_range(1);
      row_flips = $urandom_range(flips);
      row_needs[lane] = count_t'(row_flips);
      column_needs[lane] = count_t'(flips - row_flips);
    end
  endtask

  // REFERENCE
  task automatic check(int vector);
    int row_used;
    int column_used;
    row_used = 0;
    column_used = 0;
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      logic fits;
      fits = eligible[lane] && row_used + int'(row_needs[lane]) <= COMMIT_BUDGET
          && column_used + int'(column_needs[lane]) <= COMMIT_BUDGET;
      if (admitted[lane] !== fits) begin
        fail($sformatf("vector %0d lane %0d admitted %b, lane order gives %b", vector, lane,
                       admitted[lane], fits));
      end
      if (int'(row_before[lane]) != row_used || int'(column_before[lane]) != column_used) begin
        fail($sformatf("vector %0d lane %0d flips below %0d/%0d, lane order gives %0d/%0d", vector,
                       lane, row_before[lane], column_before[lane], row_used, column_used));
      end
      if (eligible[lane] && !fits) drops_at[lane]++;
      if (fits) begin
        row_used += int'(row_needs[lane]);
        column_used += int'(column_needs[lane]);
      end
    end
  endtask

  initial begin
    for (int vector = 0; vector < VECTORS; vector++) begin
      int load;
      load = (vector / 1000) % 10;
      draw(40 + 6 * load, 10 * load);
      #1ns;
      check(vector);
    end

    // Every lane past the free ones must have seen a drop
    for (int lane = COMMIT_BUDGET / 2; lane < ENGINE_LANES; lane++) begin
      if (drops_at[lane] == 0) fail($sformatf("no drop at lane %0d", lane));
    end
    $display("%0d vectors over %0d lanes, drops at the last lane: %0d", VECTORS, ENGINE_LANES,
             drops_at[ENGINE_LANES-1]);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
