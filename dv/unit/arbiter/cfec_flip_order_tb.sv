// Random simulation of the flip-order proof harness with its assertions on.
module cfec_flip_order_tb;
  import cfec_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int CYCLES_DEFAULT = 40_000;
  localparam int RESET_GAP = 5_000;  // mean clocks between resets
  localparam int LANE_W = $clog2(ENGINE_LANES);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // FREE INPUTS
  slot_t start_block;
  logic [3:0] start_slot;
  logic [BANKS-1:0] bank_read;
  logic [BANKS-1:0][ENGINE_LANES-1:0] candidate_valid;
  synd_t [BANKS-1:0][ENGINE_LANES-1:0] candidate_syndrome;
  logic [BANKS-1:0][ENGINE_LANES-1:0][1:0] candidate_flip;
  pos_t [BANKS-1:0][ENGINE_LANES-1:0][1:0] candidate_position;

  logic [FLIP_PORTS-1:0] flip_valid;
  logic [$clog2(ENGINES+1)-1:0] engine_decodes;
  logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes;

  cfec_arbiter_harness u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_block       (start_block),
      .start_slot        (start_slot),
      .bank_read         (bank_read),
      .candidate_valid   (candidate_valid),
      .candidate_syndrome(candidate_syndrome),
      .candidate_flip    (candidate_flip),
      .candidate_position(candidate_position),
      .flip_valid        (flip_valid),
      .engine_decodes    (engine_decodes),
      .flip_writes       (flip_writes)
  );

  // STIMULUS
  // Flip offsets are drawn mostly from the tiles of the next two reads, where
  // the late stale drops meet them, and from the tile eight slots on.
  function automatic pos_t draw_position(logic [2:0] tile);
    logic [2:0] target;
    int choice;
    choice = $urandom_range(99);
    target = choice < 30 ? tile : choice < 55 ? tile + 3'd1 : choice < 80 ? tile + 3'd2 : 3'($urandom);
    return pos_t'({1'($urandom), target, LANE_W'($urandom)});
  endfunction

  logic [2:0] next_tile;  // tile of the read whose candidates arrive now

  task automatic draw_inputs();
    start_block = slot_t'($urandom);
    start_slot  = 4'($urandom);
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_read[bank] = $urandom_range(99) < 85;
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        candidate_valid[bank][lane] = $urandom_range(99) < 60;
        candidate_syndrome[bank][lane] = synd_t'($urandom);
        candidate_flip[bank][lane] = $urandom_range(99) < 70 ? 2'b11 : 2'b01;
        for (int index = 0; index < 2; index++) begin
          candidate_position[bank][lane][index] = draw_position(next_tile);
        end
        if (candidate_position[bank][lane][0] == candidate_position[bank][lane][1]) begin
          candidate_position[bank][lane][1] = candidate_position[bank][lane][1] ^ pos_t'(1);
        end
      end
    end
  endtask

  // SEQUENCE
  int cycles;
  int resets;
  int flips;
  int early_drops;
  int late_drops;
  int same_slot_drops;

  always @(posedge clk) begin
    if (rst_n) begin
      flips <= flips + $countones(flip_valid);
      early_drops <= early_drops + $countones(
          u_dut.u_arbiter.u_budget.budget_valid & u_dut.u_arbiter.budget_early_stale
      );
      late_drops <= late_drops + $countones(
          u_dut.u_arbiter.select_admitted & u_dut.u_arbiter.u_select.late_stale
      );
      same_slot_drops <= same_slot_drops + $countones(
          u_dut.u_arbiter.u_select.left & ~u_dut.u_arbiter.u_select.granted
      );
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = CYCLES_DEFAULT;
    void'($urandom(seed));
    resets = 0;
    flips = 0;
    early_drops = 0;
    late_drops = 0;
    same_slot_drops = 0;
    next_tile = '0;
    rst_n = 1'b0;
    draw_inputs();
    @(posedge clk);
    #0.2ns;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      next_tile = 3'(u_dut.slot_index - 4'(8));
      draw_inputs();
      @(posedge clk);
      #0.2ns;
      rst_n = $urandom_range(RESET_GAP - 1) != 0;
      if (!rst_n) resets++;
    end

    $display("N=%0d: %0d clocks, %0d resets, %0d flips, drops: %0d early, %0d late, %0d same slot",
             N, cycles, resets, flips, early_drops, late_drops, same_slot_drops);
    if (resets == 0 || early_drops == 0 || late_drops == 0 || same_slot_drops == 0) begin
      $fatal(1, "FAIL: a drop rule or a reset was never reached");
    end
    $display("PASS");
    $finish;
  end

endmodule
