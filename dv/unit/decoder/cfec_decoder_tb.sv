// Decoder core testbench, checked row by row against the C window model.
module cfec_decoder_tb;
  timeunit 1ns; timeprecision 1ps;
  import cfec_pkg::*;

  localparam int SOFT_BITS = WRITE_BITS * SOFT_W;
  localparam int DRAIN_WAIT = 600;  // idle clocks after the last write
  localparam int WATCHDOG_CYCLES = 200000;
  localparam realtime HALF_PERIOD = 1.25ns;

  import "DPI-C" function int tb_start(
    input  int    n,
    input  int    seed,
    input  string case_name,
    output int    rel_threshold,
    output int    gate_enable
  );
  import "DPI-C" function int tb_next_write(
    output int                 gap,
    output int                 reset_clocks,
    output int                 flush,
    output bit [SOFT_BITS-1:0] soft_bits,
    output int                 write_index,
    output int                 block_start,
    output int                 frame_start,
    output int                 erased,
    output int                 discontinuity,
    output int                 frame_missed,
    output int                 three_core
  );
  import "DPI-C" function void tb_write_applied();
  import "DPI-C" function void tb_completed(input int clock);
  import "DPI-C" function void tb_flip_writes(
    input int clock,
    input int count
  );
  import "DPI-C" function void tb_reset();
  import "DPI-C" function void tb_block(
    input int flagged,
    input int frame_start,
    input int three_core
  );
  import "DPI-C" function void tb_drain(
    input int                  clock,
    input int                  row_group,
    input bit [WRITE_BITS-1:0] bits,
    input bit [WRITE_BITS-1:0] flips
  );
  import "DPI-C" function void tb_protocol_error(
    input int block_valid,
    input int drain_valid,
    input int row_group
  );
  import "DPI-C" function int tb_finish(
    input int     drain_starts,
    input longint engine_decodes,
    input longint flip_writes
  );

  logic clk;
  logic rst_n;
  logic [$clog2(ENGINES+1)-1:0] engine_decodes;
  logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes;

  cfec_fill_if fill ();
  cfec_cfg_if cfg ();
  cfec_drain_if drain ();
  cfec_block_if block ();

  cfec_decoder u_decoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill          (fill.sink),
      .cfg           (cfg.unit),
      .drain         (drain.source),
      .block         (block.source),
      .engine_decodes(engine_decodes),
      .flip_writes   (flip_writes)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // CONFIGURATION
  // DPI results are int, and only their low bits drive the interfaces
  /* verilator lint_off UNUSEDSIGNAL */
  int rel_threshold;
  int gate_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] rel_threshold_bits;
  logic gate_enable_bit;

  assign rel_threshold_bits = 2'(rel_threshold);
  assign gate_enable_bit = gate_enable != 0;
  assign fill.rel_threshold = rel_threshold_bits;

  assign cfg.modulation = MOD_QPSK;
  assign cfg.core_enable = '1;
  assign cfg.gate_enable = gate_enable_bit;
  assign cfg.aw_tolerance = 6'd6;
  assign cfg.lock_count = 4'd3;
  assign cfg.unlock_count = 4'd4;
  assign cfg.id_persist = 4'd3;
  assign cfg.read_margin = 8'd4;
  assign cfg.lost_frames = 8'd4;
  assign cfg.rel_threshold = rel_threshold_bits;
  assign cfg.ewma_shift = 3'd3;
  assign cfg.ber_edge = 8'd8;
  assign cfg.fault_level = 16'd2048;
  assign cfg.fault_enter = 8'd4;
  assign cfg.fault_exit = 8'd8;
  assign cfg.three_core = 1'b0;
  assign cfg.resync_request = 1'b0;
  assign cfg.apply_pending = 1'b0;
  assign cfg.apply_load = 1'b0;

  // MONITOR
  longint engine_decode_total;
  longint flip_write_total;
  int drain_starts;
  logic was_in_reset;

  function automatic int clock_count();
    return int'(($realtime - HALF_PERIOD) / (2 * HALF_PERIOD));
  endfunction

  always @(posedge clk) begin
    if (clock_count() > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", clock_count());

    if (!rst_n) begin
      if (!was_in_reset) tb_reset();
      was_in_reset <= 1'b1;
      drain_starts <= 0;
      engine_decode_total <= 0;
      flip_write_total <= 0;
    end else begin
      was_in_reset <= 1'b0;

      if (fill.valid && fill.write_index == 4'(WRITES_PER_BLOCK - 1)) tb_completed(clock_count());

      // The descriptor belongs to the clock of the first row group
      if (block.valid != (drain.valid && drain.row_group == 0)) begin
        tb_protocol_error(int'(block.valid), int'(drain.valid), int'(drain.row_group));
      end
      if (drain.valid && drain.row_group == 0) begin
        tb_block(int'(block.flagged), int'(block.frame_start), int'(block.three_core));
      end

      if (drain.valid) tb_drain(clock_count(), int'(drain.row_group), drain.bits, drain.flips);

      drain_starts <= drain_starts + int'(u_decoder.window_control.drain_start);
      engine_decode_total <= engine_decode_total + longint'(engine_decodes);
      flip_write_total <= flip_write_total + longint'(flip_writes);
      if (flip_writes != 0) tb_flip_writes(clock_count(), int'(flip_writes));
    end
  end

  // STIMULUS
  string case_name;
  int seed;
  int gap;
  int reset_clocks;
  int flush;
  bit [SOFT_BITS-1:0] soft_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  int write_index;
  /* verilator lint_on UNUSEDSIGNAL */
  int block_start;
  int frame_start;
  int erased;
  int discontinuity;
  int frame_missed;
  int three_core;
  int errors;

  initial begin
    rst_n = 1'b0;
    fill.valid = 1'b0;
    fill.rows = '0;
    fill.write_index = '0;
    fill.block_start = 1'b0;
    fill.frame_start = 1'b0;
    fill.erased = 1'b0;
    fill.discontinuity = 1'b0;
    fill.frame_missed = 1'b0;
    fill.three_core = 1'b0;
    fill.flush = 1'b0;

    if (!$value$plusargs("case=%s", case_name)) case_name = "errors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (tb_start(N, seed, case_name, rel_threshold, gate_enable) < 0) $fatal(1, "bad test case");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (tb_next_write(
        gap,
        reset_clocks,
        flush,
        soft_bits,
        write_index,
        block_start,
        frame_start,
        erased,
        discontinuity,
        frame_missed,
        three_core
    ) != 0) begin
      // Idle clocks, the first one carrying a flush
      for (int i = 0; i < gap; i++) begin
        @(posedge clk);
        fill.valid <= 1'b0;
        fill.flush <= flush != 0 && i == 0;
      end

      // Datapath reset under traffic
      if (reset_clocks > 0) begin
        @(posedge clk);
        fill.valid <= 1'b0;
        rst_n <= 1'b0;
        repeat (reset_clocks) @(posedge clk);
        rst_n <= 1'b1;
      end

      @(posedge clk);
      fill.valid <= 1'b1;
      fill.flush <= 1'b0;
      fill.rows <= soft_bits;
      fill.write_index <= 4'(write_index);
      fill.block_start <= block_start != 0;
      fill.frame_start <= frame_start != 0;
      fill.erased <= erased != 0;
      fill.discontinuity <= discontinuity != 0;
      fill.frame_missed <= frame_missed != 0;
      fill.three_core <= three_core != 0;
      tb_write_applied();
    end

    @(posedge clk);
    fill.valid <= 1'b0;
    repeat (DRAIN_WAIT) @(posedge clk);

    errors = tb_finish(drain_starts, engine_decode_total, flip_write_total);
    if (errors != 0) $fatal(1, "decoder test failed with %0d errors", errors);
    $finish;
  end
endmodule
