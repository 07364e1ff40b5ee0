// Random simulation of the proof harness with the store invariant checker bound in.
module cfec_proof_tb;
  import cfec_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int CYCLES_DEFAULT = 40_000;
  localparam int RESET_GAP = 6_000;  // mean clocks between datapath resets

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // FREE INPUTS
  logic fill_request;
  soft_t [N-1:0] fill_soft;
  logic [MAG_W-1:0] rel_threshold;
  logic clear_request;
  logic drain_request;
  logic [BANKS-1:0] decode_request;
  logic [BANKS-1:0][1:0] flip_request;
  logic [BANKS-1:0][1:0][M-1:0] flip_position;

  synd_t [BANKS-1:0][ENGINE_LANES-1:0] read_syndromes;
  logic [STORES-1:0] store_zero;
  logic [BANKS-1:0][ENGINE_LANES-1:0] lookup_touched;
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] row_marks;
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] column_marks;
  logic drain_valid;
  logic [3:0] drain_row_group;
  logic [ROWS_PER_WRITE-1:0][N-1:0] drain_bits;
  logic [ROWS_PER_WRITE-1:0][N-1:0] drain_flips;

  cfec_proof_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_request   (fill_request),
      .fill_soft      (fill_soft),
      .rel_threshold  (rel_threshold),
      .clear_request  (clear_request),
      .drain_request  (drain_request),
      .decode_request (decode_request),
      .flip_request   (flip_request),
      .flip_position  (flip_position),
      .read_syndromes (read_syndromes),
      .store_zero     (store_zero),
      .lookup_touched (lookup_touched),
      .row_marks      (row_marks),
      .column_marks   (column_marks),
      .drain_valid    (drain_valid),
      .drain_row_group(drain_row_group),
      .drain_bits     (drain_bits),
      .drain_flips    (drain_flips)
  );

  // STIMULUS
  int fill_percent;
  int decode_percent;
  int flip_percent;

  function automatic logic chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // The mix changes every few hundred clocks, so that runs of back-to-back
  // blocks and runs of sparse traffic both occur
  task automatic choose_mix();
    fill_percent   = 20 + $urandom_range(80);
    decode_percent = $urandom_range(100);
    flip_percent   = 30 + $urandom_range(70);
  endtask

  task automatic drive_random();
    fill_request = chance(fill_percent);
    foreach (fill_soft[column]) fill_soft[column] = soft_t'($urandom_range(7));
    clear_request = chance(30);
    drain_request = chance(30);
    for (int bank = 0; bank < BANKS; bank++) begin
      decode_request[bank] = chance(decode_percent);
      for (int flip = 0; flip < 2; flip++) begin
        flip_request[bank][flip]  = chance(flip_percent);
        flip_position[bank][flip] = M'($urandom_range(2 * N - 1));
      end
    end
  endtask

  // EVENT COUNTS
  int cycle;
  int shifts;
  int full_windows;
  int late_commits;
  int discarded_flips;
  int diagonal_meets;
  int resets;
  int resets_in_traffic;
  int first_clock_fills;
  int bank_commits[BANKS];
  logic reset_ended;

  always @(posedge clk) begin
    if (rst_n) begin
      int meets;
      meets = 0;
      for (int bank = 1; bank < BANKS; bank++) begin
        for (int flip = 0; flip < 2; flip++) begin
          if (u_dut.diagonal_taken[bank-1] && u_dut.flip_kept[bank][flip]
              && flip_position[bank][flip] == M'(u_dut.entry)) begin
            meets++;
          end
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (u_dut.decode_now[bank]) bank_commits[bank] <= bank_commits[bank] + 1;
      end
      diagonal_meets <= diagonal_meets + meets;
      shifts <= shifts + int'(u_dut.shift_next);
      full_windows <= full_windows + int'(u_dut.shift_next && u_dut.blocks_done == 4'(SLOTS));
      late_commits <= late_commits + int'(|u_dut.decode_now && u_dut.late);
      discarded_flips <= discarded_flips + int'(|u_dut.column_flip[0] && !u_dut.late);
      first_clock_fills <= first_clock_fills + int'(reset_ended && u_dut.fill_now);
    end
    reset_ended <= !rst_n;
  end

  // MAIN
  initial begin
    int seed;
    int cycles;
    int next_reset;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = CYCLES_DEFAULT;
    void'($urandom(seed));

    cycle = 0;
    shifts = 0;
    full_windows = 0;
    late_commits = 0;
    discarded_flips = 0;
    diagonal_meets = 0;
    resets = 0;
    resets_in_traffic = 0;
    first_clock_fills = 0;
    foreach (bank_commits[bank]) bank_commits[bank] = 0;
    rel_threshold = 2'd3;
    choose_mix();
    drive_random();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    next_reset = RESET_GAP / 2 + $urandom_range(RESET_GAP);

    while (cycle < cycles) begin
      @(negedge clk);
      cycle++;
      if (cycle % 500 == 0) choose_mix();
      drive_random();

      // Datapath reset in mid-traffic, then a write in the first clock after it
      if (cycle == next_reset) begin
        resets++;
        if (u_dut.blocks_done != '0) resets_in_traffic++;
        rst_n = 1'b0;
        repeat ($urandom_range(1, 4)) @(negedge clk);
        rst_n = 1'b1;
        drive_random();
        fill_request = 1'b1;
        next_reset   = cycle + RESET_GAP / 2 + $urandom_range(RESET_GAP);
      end
    end

    $display("proof: N=%0d, %0d clocks, %0d shifts, %0d with a full window", N, cycles, shifts,
             full_windows);
    $display("proof: commits per bank %0d %0d %0d %0d %0d, %0d late, %0d discarded, %0d diagonal",
             bank_commits[0], bank_commits[1], bank_commits[2], bank_commits[3], bank_commits[4],
             late_commits, discarded_flips, diagonal_meets);
    $display("proof: %0d resets, %0d in traffic, %0d writes in the first clock after one", resets,
             resets_in_traffic, first_clock_fills);
    if (full_windows == 0 || late_commits == 0 || discarded_flips == 0 || diagonal_meets == 0
        || resets_in_traffic == 0 || first_clock_fills == 0) begin
      $fatal(1, "proof: FAIL, the traffic missed a case the invariant must survive");
    end
    foreach (bank_commits[bank]) begin
      if (bank_commits[bank] == 0) $fatal(1, "proof: FAIL, bank %0d never committed", bank);
    end
    $display("proof: PASS");
    $finish;
  end

endmodule
