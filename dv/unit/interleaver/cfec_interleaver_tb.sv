// Unit testbench of the cross-core interleaver against a stream model of the map.
module cfec_interleaver_tb;
  import cfec_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int FRAMES = 40;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int FRAME_ROWS = BLOCKS_PER_FRAME * N;
  localparam int STREAM_BITS = DATA_CLOCKS_3 * TRIB_BITS;

  typedef struct {
    soft_t [ROWS_PER_WRITE-1:0][N-1:0] rows;
    int write_index;
    bit block_start;
    bit frame_start;
    bit erased;
    bit discontinuity;
    bit frame_missed;
    bit three_core;
    bit [1:0] rel_threshold;
  } write_t;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;
  int   cycle;
  int   missed_four;  // missed frames driven whole with four cores
  int   missed_three;  // and with three
  int   missed_at_resync;  // missed frames reported with a resynchronization or just after one
  int   missed_writes;  // writes seen with the missed mark

  cfec_cfg_if cfg ();
  cfec_deskew_if deskewed ();
  cfec_fill_if fill ();

  cfec_interleaver u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .in   (deskewed.sink),
      .fill (fill.source)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // REFERENCE MODEL
  // The map is rebuilt from the per-tributary bit streams of each frame, the
  // way the specification states it, one write at a time.
  soft_t stream_bits[TRIBS][STREAM_BITS];
  bit stream_erased[TRIBS][STREAM_BITS];
  int stream_length;
  bit [1:0] rel_threshold;  // REL_THR of the frame being driven
  write_t expected[$];
  write_t observed[$];

  task automatic capture_clock(input soft_t [CORES-1:0][CORE_BITS-1:0] word,
                               input logic [CORES-1:0] erased);
    for (int lane = 0; lane < CORES; lane++) begin
      for (int polarization = 0; polarization < POLS; polarization++) begin
        for (int bit_index = 0; bit_index < TRIB_BITS; bit_index++) begin
          stream_bits[lane*POLS+polarization][stream_length+bit_index] =
              word[lane][polarization*TRIB_BITS+bit_index];
          stream_erased[lane*POLS+polarization][stream_length+bit_index] = erased[lane];
        end
      end
    end
    stream_length += TRIB_BITS;
  endtask

  task automatic build_frame(input bit three_core, input bit discontinuity, input bit missed);
    int tributaries;
    int pointer[TRIBS];
    tributaries = three_core ? 6 : 8;
    pointer = '{default: 0};
    for (int first = 0; first < FRAME_ROWS; first += ROWS_PER_WRITE) begin
      write_t write;
      write.rows   = '0;
      write.erased = 1'b0;
      for (int tributary = 0; tributary < tributaries; tributary++) begin
        int listed_row[$];
        int listed_segment[$];
        int count;
        listed_row.delete();
        listed_segment.delete();
        for (int row = first; row < first + ROWS_PER_WRITE; row++) begin
          for (int segment = 0; segment < SEGMENTS; segment++) begin
            if ((row + segment) % tributaries == tributary) begin
              listed_row.push_back(row - first);
              listed_segment.push_back(segment);
            end
          end
        end
        count = listed_row.size();
        for (int i = 0; i < count * SEG_BITS; i++) begin
          write.rows[listed_row[i%count]][listed_segment[i%count]*SEG_BITS+i/count] =
              stream_bits[tributary][pointer[tributary]+i];
          if (stream_erased[tributary][pointer[tributary]+i]) write.erased = 1'b1;
        end
        pointer[tributary] += count * SEG_BITS;
      end
      write.write_index = (first / ROWS_PER_WRITE) % WRITES_PER_BLOCK;
      write.block_start = write.write_index == 0;
      write.frame_start = first == 0;
      write.discontinuity = first == 0 && discontinuity;
      write.frame_missed = first == 0 && missed;
      write.three_core = three_core;
      write.rel_threshold = rel_threshold;
      expected.push_back(write);
    end
    for (int tributary = 0; tributary < tributaries; tributary++) begin
      if (pointer[tributary] != stream_length) begin
        $display("ERROR: reference: tributary %0d used %0d of %0d bits", tributary,
                 pointer[tributary], stream_length);
        errors++;
      end
    end
  endtask

  // FLUSH CHECK
  // A resynchronization reported after a frame flushes the window in the
  // clock after the later of the frame's last write and the report.
  localparam realtime PERIOD = 2.5ns;
  localparam int WRITES_PER_FRAME = BLOCKS_PER_FRAME * WRITES_PER_BLOCK;

  bit frame_driven;  // a frame was driven since the last report
  bit flush_due;
  realtime resync_time;
  realtime last_write_time;
  int frame_writes;
  int flushes;

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        flush_due = 1'b0;
        frame_driven = 1'b0;
        frame_writes = 0;
      end else begin
        if (fill.valid) begin
          frame_writes = fill.frame_start ? 1 : frame_writes + 1;
          if (fill.frame_start && flush_due) begin
            $display("ERROR: frame started with a flush still due");
            errors++;
            flush_due = 1'b0;
          end
          if (frame_writes == WRITES_PER_FRAME) last_write_time = $realtime;
        end
        if (fill.flush) begin
          realtime due_time;
          due_time = (resync_time > last_write_time ? resync_time : last_write_time) + PERIOD;
          if (fill.valid) begin
            $display("ERROR: flush strobe with a write");
            errors++;
          end
          if (!flush_due || frame_writes != WRITES_PER_FRAME || $realtime != due_time) begin
            $display("ERROR: flush at %0t, due %0b at %0t after %0d writes", $realtime, flush_due,
                     due_time, frame_writes);
            errors++;
          end
          flush_due = 1'b0;
          flushes++;
        end else if (flush_due && $realtime > resync_time + PERIOD
                     && frame_writes == WRITES_PER_FRAME
                     && $realtime > last_write_time + PERIOD) begin
          $display("ERROR: no flush after the report at %0t", resync_time);
          errors++;
          flush_due = 1'b0;
        end
      end
    end
  end

  task automatic report_resync();
    deskewed.resync <= 1'b1;
    if (frame_driven) begin
      flush_due   = 1'b1;
      resync_time = $realtime;
    end
    frame_driven = 1'b0;
  endtask

  // MONITOR
  // Outputs are sampled and inputs driven at the falling edge, away from the
  // flops, so no process order of the simulator matters
  always @(negedge clk) begin
    if (rst_n && fill.valid) begin
      write_t write;
      write.rows = fill.rows;
      write.write_index = int'(fill.write_index);
      write.block_start = fill.block_start;
      write.frame_start = fill.frame_start;
      write.erased = fill.erased;
      write.discontinuity = fill.discontinuity;
      write.frame_missed = fill.frame_missed;
      write.three_core = fill.three_core;
      write.rel_threshold = fill.rel_threshold;
      observed.push_back(write);
    end
  end

  task automatic compare_writes();
    while (expected.size() > 0 && observed.size() > 0) begin
      write_t want;
      write_t got;
      want = expected.pop_front();
      got  = observed.pop_front();
      checks++;
      if (got.rows !== want.rows) begin
        for (int row = 0; row < ROWS_PER_WRITE; row++) begin
          for (int column = 0; column < N; column++) begin
            if (got.rows[row][column] !== want.rows[row][column] && errors < 20) begin
              $display("ERROR: check %0d write %0d row %0d column %0d: got %0d, expected %0d",
                       checks, want.write_index, row, column, got.rows[row][column],
                       want.rows[row][column]);
              errors++;
            end
          end
        end
        errors++;
      end
      if (got.frame_missed) missed_writes++;
      if (got.write_index != want.write_index || got.block_start != want.block_start
          || got.frame_start != want.frame_start || got.erased != want.erased
          || got.discontinuity != want.discontinuity || got.frame_missed != want.frame_missed
          || got.three_core != want.three_core || got.rel_threshold != want.rel_threshold) begin
        $display(
            "ERROR: write %0d marks: got index %0d block %0b frame %0b erased %0b disc %0b missed %0b three %0b threshold %0d, expected erased %0b disc %0b missed %0b three %0b threshold %0d",
            want.write_index, got.write_index, got.block_start, got.frame_start, got.erased,
            got.discontinuity, got.frame_missed, got.three_core, got.rel_threshold, want.erased,
            want.discontinuity, want.frame_missed, want.three_core, want.rel_threshold);
        errors++;
      end
    end
  endtask

  // DRIVER
  // The missed mark counts only with the frame start, so every other clock
  // carries junk there
  task automatic idle_clock();
    deskewed.valid <= 1'b0;
    deskewed.resync <= 1'b0;
    deskewed.frame_start <= 1'b0;
    deskewed.discontinuity <= 1'b0;
    deskewed.frame_missed <= 1'($urandom_range(1));
    deskewed.soft_bits <= 'x;
    @(negedge clk);
  endtask

  task automatic drive_clock(input bit frame_start, input bit discontinuity, input bit missed,
                             input bit three_core, input int erase_percent, input bit capture);
    soft_t [CORES-1:0][CORE_BITS-1:0] word;
    logic [CORES-1:0] erased;
    logic [CORES-1:0] substituted;
    for (int lane = 0; lane < CORES; lane++) begin
      for (int bit_index = 0; bit_index < CORE_BITS; bit_index++) begin
        word[lane][bit_index] = soft_t'($urandom);
      end
      erased[lane] = $urandom_range(99) < erase_percent;
      substituted[lane] = $urandom_range(99) < erase_percent;
    end
    deskewed.valid <= 1'b1;
    deskewed.resync <= 1'b0;
    deskewed.soft_bits <= word;
    deskewed.erased <= erased;
    deskewed.substituted <= substituted;
    deskewed.frame_start <= frame_start;
    deskewed.discontinuity <= discontinuity;
    deskewed.frame_missed <= frame_start ? missed : 1'($urandom_range(1));
    deskewed.three_core <= three_core;
    deskewed.rel_threshold <= rel_threshold;
    if (capture) capture_clock(word, erased | substituted);
    @(negedge clk);
  endtask

  // Drives one frame, or its first clocks when cut is not negative. A
  // resynchronization is reported with the data clock resync_at before the
  // last one, or -resync_at clocks after it, and none when resync_at is
  // NO_RESYNC. The discontinuity and missed marks are drawn, or forced by a
  // pick of 0 or 1.
  localparam int NO_RESYNC = -1000;

  task automatic drive_frame(input bit three_core, input int gap_percent, input int cut,
                             input int resync_at = NO_RESYNC, input int missed_pick = -1,
                             input int discontinuity_pick = -1);
    int clocks;
    bit discontinuity;
    bit missed;
    int erase_percent;
    clocks = three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4;
    discontinuity = discontinuity_pick >= 0 ? discontinuity_pick != 0 : $urandom_range(3) == 0;
    missed = missed_pick >= 0 ? missed_pick != 0 : $urandom_range(3) == 0;
    erase_percent = $urandom_range(3) == 0 ? 0 : $urandom_range(4);
    rel_threshold = 2'($urandom_range(3));
    stream_length = 0;
    frame_driven = 1'b1;
    for (int data_clock = 0; data_clock < clocks; data_clock++) begin
      if (cut >= 0 && data_clock == cut) return;
      while ($urandom_range(99) < gap_percent) idle_clock();
      if (resync_at >= 0 && data_clock == clocks - 1 - resync_at) begin
        deskewed.valid <= 1'b1;
        report_resync();
        drive_clock_keep(data_clock == 0, discontinuity, missed, three_core, erase_percent);
      end else begin
        drive_clock(data_clock == 0, discontinuity, missed, three_core, erase_percent, 1'b1);
      end
    end
    build_frame(three_core, discontinuity, missed);
    if (missed && three_core) missed_three++;
    else if (missed) missed_four++;
    if (resync_at < 0 && resync_at != NO_RESYNC) begin
      repeat (-resync_at - 1) idle_clock();
      deskewed.valid <= 1'b0;
      deskewed.frame_start <= 1'b0;
      report_resync();
      @(negedge clk);
      repeat (8) idle_clock();
    end
    repeat (OH_CLOCKS) idle_clock();
  endtask

  // A data clock driven with the resync report that the caller has set
  task automatic drive_clock_keep(input bit frame_start, input bit discontinuity, input bit missed,
                                  input bit three_core, input int erase_percent);
    soft_t [CORES-1:0][CORE_BITS-1:0] word;
    logic [CORES-1:0] erased;
    logic [CORES-1:0] substituted;
    for (int lane = 0; lane < CORES; lane++) begin
      for (int bit_index = 0; bit_index < CORE_BITS; bit_index++) begin
        word[lane][bit_index] = soft_t'($urandom);
      end
      erased[lane] = $urandom_range(99) < erase_percent;
      substituted[lane] = $urandom_range(99) < erase_percent;
    end
    deskewed.soft_bits <= word;
    deskewed.erased <= erased;
    deskewed.substituted <= substituted;
    deskewed.frame_start <= frame_start;
    deskewed.discontinuity <= discontinuity;
    deskewed.frame_missed <= frame_start ? missed : 1'($urandom_range(1));
    deskewed.three_core <= three_core;
    deskewed.rel_threshold <= rel_threshold;
    capture_clock(word, erased | substituted);
    @(negedge clk);
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    missed_four = 0;
    missed_three = 0;
    missed_at_resync = 0;
    missed_writes = 0;
    cfg.modulation = MOD_QPSK;
    cfg.core_enable = '1;
    cfg.three_core = 1'b0;
    cfg.resync_request = 1'b0;
    cfg.apply_pending = 1'b0;
    cfg.apply_load = 1'b0;
    deskewed.erased = '0;
    deskewed.substituted = '0;
    deskewed.three_core = 1'b0;
    deskewed.rel_threshold = 2'd3;
    deskewed.resync = 1'b0;
    flushes = 0;
    rst_n = 1'b0;
    @(negedge clk);
    idle_clock();
    repeat (3) idle_clock();
    rst_n <= 1'b1;
    idle_clock();

    // Four cores, then three, then mixed with gaps
    repeat (4) drive_frame(1'b0, 0, -1);
    repeat (4) drive_frame(1'b1, 0, -1);
    for (int frame = 0; frame < FRAMES; frame++) begin
      drive_frame(1'($urandom_range(1)), $urandom_range(30), -1);
      compare_writes();
    end

    // Resynchronizations reported with the last data clocks, as at full size,
    // and after the frame, as at reduced size. A second report with no frame
    // in between flushes nothing. The frame before the report and the
    // discontinuity-marked one after it are missed in turn, each alone and
    // both together.
    repeat (6) idle_clock();
    report_resync();
    @(negedge clk);
    repeat (6) idle_clock();
    for (int frame = 0; frame < 12; frame++) begin
      int resync_at;
      int missed_before;
      int missed_after;
      // Reports 1 to 3 clocks after the last data clock meet its write
      if (frame % 2 == 0) resync_at = $urandom_range(2);
      else if (frame < 6) resync_at = -(frame / 2 + 1);
      else resync_at = -$urandom_range(4, 20);
      missed_before = frame % 4 == 1 || frame % 4 == 3 ? 1 : 0;
      missed_after  = frame % 4 == 2 || frame % 4 == 3 ? 1 : 0;
      drive_frame(1'($urandom_range(1)), $urandom_range(20), -1, resync_at, missed_before);
      if (frame % 3 == 0) begin
        report_resync();
        @(negedge clk);
        repeat (4) idle_clock();
      end
      drive_frame(1'($urandom_range(1)), 0, -1, NO_RESYNC, missed_after, 1);
      missed_at_resync += missed_before + missed_after;
      compare_writes();
    end
    repeat (6) idle_clock();
    if (flushes != 13) begin
      $display("ERROR: %0d flushes, expected 13", flushes);
      errors++;
    end

    // Reset in mid-frame, then the tail of a frame that must be ignored
    repeat (6) idle_clock();
    compare_writes();
    drive_frame(1'b1, 10, 37, NO_RESYNC, 1);
    rst_n <= 1'b0;
    idle_clock();
    idle_clock();
    observed.delete();
    rst_n <= 1'b1;
    for (int data_clock = 0; data_clock < 9; data_clock++) begin
      drive_clock(1'b0, 1'b0, 1'b0, 1'b0, 0, 1'b0);
    end
    repeat (4) idle_clock();
    if (observed.size() != 0) begin
      $display("ERROR: %0d writes after reset without a frame start", observed.size());
      errors++;
      observed.delete();
    end
    drive_frame(1'b0, 5, -1, NO_RESYNC, 0);
    drive_frame(1'b1, 5, -1, NO_RESYNC, 1);
    drive_frame(1'b0, 0, -1, NO_RESYNC, 1);

    repeat (8) idle_clock();
    compare_writes();
    if (expected.size() != 0 || observed.size() != 0) begin
      $display("ERROR: %0d expected and %0d observed writes left over", expected.size(),
               observed.size());
      errors++;
    end
    if (checks < (FRAMES + 32) * BLOCKS_PER_FRAME * WRITES_PER_BLOCK) begin
      $display("ERROR: only %0d writes checked", checks);
      errors++;
    end
    if (missed_four == 0 || missed_three == 0 || missed_at_resync < 12
        || missed_writes != missed_four + missed_three) begin
      $display(
          "ERROR: %0d missed writes for %0d missed frames with four cores, %0d with three, %0d around a resynchronization",
          missed_writes, missed_four, missed_three, missed_at_resync);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS cfec_interleaver_tb N=%0d: %0d writes checked, %0d flushes, %0d missed frames",
               N, checks, flushes, missed_writes);
    end else begin
      $fatal(1, "FAIL cfec_interleaver_tb N=%0d: %0d errors in %0d writes", N, errors, checks);
    end
    $finish;
  end

endmodule
