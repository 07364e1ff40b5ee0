module cfec_output_tb;
  import cfec_pkg::*;
  import cfec_output_reference::*;
  timeunit 1ns; timeprecision 1ps;

  localparam longint CLOCK_LIMIT = 200_000;

  logic clk;
  logic rst_n;
  logic presetn;

  cfec_drain_if drain ();
  cfec_block_if block ();
  cfec_axis_if beats ();
  cfec_status_if status ();

  logic               deframer_dropped;
  logic               m_axis_tvalid;
  logic               m_axis_tready;
  logic [TDATA_W-1:0] m_axis_tdata;
  logic [TKEEP_W-1:0] m_axis_tkeep;
  logic               m_axis_tlast;
  logic [TUSER_W-1:0] m_axis_tuser;

  cfec_deframer u_deframer (
      .clk         (clk),
      .rst_n       (rst_n),
      .drain       (drain),
      .block       (block),
      .beats       (beats),
      .status      (status),
      .dropped_beat(deframer_dropped)
  );

  cfec_output_stage u_output_stage (
      .clk             (clk),
      .presetn         (presetn),
      .rst_n           (rst_n),
      .beats           (beats),
      .upstream_dropped(deframer_dropped),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .status          (status)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  payload_model payload;
  fifo_model    fifo;
  int           errors;
  longint       clock_count;
  int           backpressure_percent;
  bit           sink_hold;  // tready held low
  int           frame_index;  // frames started by the driver
  int           three_core_percent;

  function automatic void fail(string text);
    errors++;
    if (errors < 30) $display("%t ERROR: %s", $time, text);
  endfunction

  // SINK
  // While tready is held low the sink can still take an exact number of beats.
  int pop_budget;

  always @(posedge clk) begin
    if (sink_hold && pop_budget > 0 && m_axis_tvalid && m_axis_tready) pop_budget--;
    if (sink_hold) m_axis_tready <= pop_budget > 0;
    else if (backpressure_percent > 0) m_axis_tready <= $urandom_range(99) >= backpressure_percent;
    else m_axis_tready <= 1'b1;
  end

  // DEFRAMER CHECK
  // Every beat the deframer offers must be the next one of the payload model.
  longint deframer_dropped_total;
  longint status_ones[CORES];
  longint status_zeros[CORES];

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (rst_n) begin
      if (deframer_dropped) deframer_dropped_total++;
      if (beats.tvalid) begin
        if (payload.expected.size() == 0) begin
          fail("deframer offered a beat that no block accounts for");
        end else begin
          beat_t want;
          want = payload.expected.pop_front();
          if (beats.tdata != want.data) fail("deframer tdata differs from the payload model");
          if (beats.tkeep != want.keep)
            fail($sformatf("deframer tkeep %h, expected %h", beats.tkeep, want.keep));
          if (beats.tlast != want.last) fail("deframer tlast differs");
          if (beats.tuser != want.user)
            fail($sformatf("deframer tuser %b, expected %b", beats.tuser, want.user));
        end
      end
      for (int core = 0; core < CORES; core++) begin
        status_ones[core] += longint'(status.corrected_ones[core]);
        status_zeros[core] += longint'(status.corrected_zeros[core]);
      end
      check_block_count();
    end
  end

  // A block's corrections come in the clock that counts the block, and never
  // in another clock
  function automatic void check_block_count();
    block_count_t want;
    if (!status.block_decoded) begin
      if (status.block_uncorrectable || status.corrected_ones != '0 || status.corrected_zeros != '0)
        fail("corrections reported without a block");
      return;
    end
    if (payload.counted.size() == 0) begin
      fail("block_decoded with no block drained");
      return;
    end
    want = payload.counted.pop_front();
    if (status.block_uncorrectable != want.flagged) fail("block_uncorrectable differs");
    for (int core = 0; core < CORES; core++) begin
      longint ones;
      longint zeros;
      ones  = longint'(status.corrected_ones[core]);
      zeros = longint'(status.corrected_zeros[core]);
      if (ones != want.ones[core])
        fail($sformatf("ones of core %0d: %0d, expected %0d", core, ones, want.ones[core]));
      if (zeros != want.zeros[core])
        fail($sformatf("zeros of core %0d: %0d, expected %0d", core, zeros, want.zeros[core]));
    end
  endfunction

  // OUTPUT STAGE CHECK
  // The stage reports its events one clock late, and presetn in that clock
  // clears them, so expected events wait a clock too.
  longint port_frames;
  longint port_beats;
  longint status_frames;
  longint status_truncations;
  longint status_dropped;
  longint expected_frames;
  longint expected_truncations;
  longint expected_dropped;
  longint delta_frames;
  longint delta_truncations;
  longint delta_dropped;

  always @(posedge clk) begin
    beat_t arriving;
    bit pop;
    longint truncations_before;
    longint dropped_before;
    arriving.data = beats.tdata;
    arriving.keep = beats.tkeep;
    arriving.last = beats.tlast;
    arriving.user = beats.tuser;
    pop = m_axis_tvalid && m_axis_tready;
    if (!presetn) begin
      if (m_axis_tvalid && clock_count > 2) fail("tvalid high in presetn");
      fifo.interface_reset();
      delta_frames <= 0;
      delta_truncations <= 0;
      delta_dropped <= 0;
    end else begin
      expected_frames += delta_frames;
      expected_truncations += delta_truncations;
      expected_dropped += delta_dropped;
      if (pop) begin
        port_beats++;
        if (m_axis_tlast) port_frames++;
        if (fifo.queue.size() == 0) begin
          fail("port beat with nothing expected");
        end else begin
          beat_t want;
          want = fifo.queue.pop_front();
          if (m_axis_tdata != want.data)
            fail($sformatf("port tdata differs at beat %0d", port_beats));
          if (m_axis_tkeep != want.keep) fail("port tkeep differs");
          if (m_axis_tlast != want.last) fail("port tlast differs");
          if (m_axis_tuser != want.user)
            fail($sformatf("port tuser %b, expected %b", m_axis_tuser, want.user));
        end
      end
      truncations_before = fifo.truncations;
      dropped_before = fifo.dropped;
      fifo.step(rst_n, beats.tvalid, beats.tfirst, arriving, pop);
      delta_frames <= longint'(pop && m_axis_tlast);
      delta_truncations <= fifo.truncations - truncations_before;
      delta_dropped <= fifo.dropped - dropped_before + longint'(deframer_dropped && rst_n);
      status_frames += longint'(status.frame_out);
      status_truncations += longint'(status.truncation);
      status_dropped += longint'(status.dropped_beats);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (clock_count > CLOCK_LIMIT) begin
      $fatal(1, "FAIL: watchdog after %0d clocks", clock_count);
    end
  end

  // DRIVER
  // Blocks wait in a queue, and one clocked process drives the drain and the
  // descriptor, so every signal gets one assignment a clock.
  typedef struct {
    block_t contents;
    int     gap;
  } job_t;

  job_t   jobs    [$];
  bit     driving;
  int     group;
  int     waited;
  block_t current;

  always @(posedge clk) begin
    bit start;
    bit group_valid;
    start = 1'b0;
    group_valid = 1'b0;
    if (!driving && jobs.size() > 0) begin
      if (waited >= jobs[0].gap) begin
        current = jobs[0].contents;
        void'(jobs.pop_front());
        driving = 1'b1;
        group   = 0;
        waited  = 0;
      end else begin
        waited++;
      end
      start = 1'b1;
    end
    if (driving) begin
      group_valid = 1'b1;
      drain.row_group <= 4'(group);
      for (int row = 0; row < ROWS_PER_WRITE; row++) begin
        drain.bits[row]  <= current.bits[group*ROWS_PER_WRITE+row];
        drain.flips[row] <= current.flips[group*ROWS_PER_WRITE+row];
      end
      group++;
      if (group == WRITES_PER_BLOCK) driving = 1'b0;
    end
    drain.valid <= group_valid;
    // The descriptor is up from before the first row group until it
    block.valid <= start;
    if (start) begin
      block_t upcoming;
      upcoming = driving ? current : jobs[0].contents;
      block.flagged <= upcoming.flagged;
      block.frame_start <= upcoming.frame_start;
      block.frame_block <= 3'(upcoming.frame_block);
      block.three_core <= upcoming.three_core;
    end
  end

  task automatic idle(int clocks);
    wait (jobs.size() == 0 && !driving);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic send_block(bit frame_start, int frame_block, bit three_core, int gap);
    job_t job;
    job.contents.frame_start = frame_start;
    job.contents.frame_block = frame_block;
    job.contents.three_core = three_core;
    job.contents.flagged = $urandom_range(99) < 20;
    for (int row = 0; row < N; row++) begin
      for (int word = 0; word < N; word += 32) begin
        job.contents.bits[row][word+:32]  = $urandom();
        job.contents.flips[row][word+:32] = $urandom() & $urandom() & $urandom() & $urandom();
      end
    end
    job.gap = gap;
    payload.add_block(job.contents);
    jobs.push_back(job);
    // Keep the queue short so that the bench's timing follows the blocks
    wait (jobs.size() < 2);
  endtask

  task automatic send_frames(int frames, int max_gap);
    repeat (frames) begin
      bit three_core;
      three_core = $urandom_range(99) < three_core_percent;
      for (int position = 0; position < BLOCKS_PER_FRAME; position++) begin
        send_block(position == 0, position, three_core, $urandom_range(max_gap));
      end
      frame_index++;
    end
  endtask

  // Wait for the deframer to empty, then pulse rst_n
  task automatic datapath_reset(int clocks);
    idle(8);
    rst_n <= 1'b0;
    payload.datapath_reset();
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain_out();
    sink_hold = 1'b0;
    backpressure_percent = 0;
    idle(OUT_FIFO_DEPTH + 200);
  endtask

  initial begin
    int seed;
    int fill_frames;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    payload = new();
    fifo = new();
    errors = 0;
    clock_count = 0;
    rst_n = 1'b0;
    presetn = 1'b0;
    sink_hold = 1'b0;
    pop_budget = 0;
    backpressure_percent = 0;
    three_core_percent = 30;
    repeat (4) @(posedge clk);

    // Both resets end together, and a block starts in the first clock
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    $display("N=%0d: frames at line rate", N);
    send_frames(6, 0);
    send_frames(4, 5);

    $display("random backpressure");
    backpressure_percent = 25;
    send_frames(8, 0);
    drain_out();

    $display("overflow with tready low");
    sink_hold = 1'b1;
    send_frames(6, 0);
    sink_hold = 1'b0;
    backpressure_percent = 40;
    send_frames(3, 0);
    drain_out();

    $display("rst_n with tready low mid-frame");
    sink_hold = 1'b1;
    send_block(1'b1, 0, 1'b0, 0);
    send_block(1'b0, 1, 1'b0, 0);
    send_block(1'b0, 2, 1'b0, 0);
    datapath_reset(5);
    // Blocks outside any frame, then a frame from the first clock
    send_block(1'b0, 4, 1'b0, 0);
    send_block(1'b0, 5, 1'b1, 0);
    repeat (20) @(posedge clk);
    sink_hold = 1'b0;
    send_frames(2, 0);
    drain_out();

    $display("rst_n with a full FIFO");
    sink_hold = 1'b1;
    send_frames(3, 0);
    send_block(1'b1, 0, 1'b0, 0);
    datapath_reset(3);
    send_frames(2, 0);
    sink_hold = 1'b0;
    drain_out();

    $display("presetn alone mid-frame");
    backpressure_percent = 20;
    fork
      send_frames(6, 1);
      begin
        for (int pulse = 0; pulse < 4; pulse++) begin
          repeat ($urandom_range(60, 200)) @(posedge clk);
          presetn <= 1'b0;
          repeat ($urandom_range(1, 6)) @(posedge clk);
          presetn <= 1'b1;
        end
      end
    join
    drain_out();

    $display("frame cut short by a frame start");
    send_block(1'b1, 0, 1'b0, 0);
    send_block(1'b0, 1, 1'b0, 0);
    send_frames(2, 0);
    drain_out();

    $display("both resets together, then frames");
    idle(8);
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    payload.datapath_reset();
    repeat (3) @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    send_frames(3, 2);
    drain_out();

    // The FIFO is brought to 128 minus one frame with tready low, so that the
    // next frame's last beat arrives with exactly one entry free
    $display("last beat of a frame with one FIFO entry free");
    three_core_percent = 0;
    sink_hold = 1'b1;
    fill_frames = (OUT_FIFO_DEPTH - 1) / BEATS_PER_FRAME;
    send_frames(fill_frames, 0);
    idle(8);
    pop_budget = fill_frames * BEATS_PER_FRAME - (OUT_FIFO_DEPTH - BEATS_PER_FRAME);
    wait (pop_budget == 0);
    send_frames(1, 0);
    idle(40);
    if (fifo.queue.size() != OUT_FIFO_DEPTH) begin
      fail($sformatf("%0d beats held after the last frame, expected %0d", fifo.queue.size(),
                     OUT_FIFO_DEPTH));
    end
    drain_out();

    // TOTALS
    if (payload.expected.size() != 0)
      fail($sformatf("%0d deframer beats never came", payload.expected.size()));
    if (fifo.queue.size() != 0) fail($sformatf("%0d port beats never came", fifo.queue.size()));
    if (payload.counted.size() != 0)
      fail($sformatf("%0d blocks never counted", payload.counted.size()));
    for (int core = 0; core < CORES; core++) begin
      if (status_ones[core] != payload.corrected_ones[core]) begin
        fail($sformatf(
             "core %0d corrected ones %0d, expected %0d",
             core,
             status_ones[core],
             payload.corrected_ones[core]
             ));
      end
      if (status_zeros[core] != payload.corrected_zeros[core]) begin
        fail($sformatf(
             "core %0d corrected zeros %0d, expected %0d",
             core,
             status_zeros[core],
             payload.corrected_zeros[core]
             ));
      end
    end
    if (deframer_dropped_total != payload.dropped_beats) begin
      fail($sformatf(
           "deframer dropped %0d beats, expected %0d", deframer_dropped_total, payload.dropped_beats
           ));
    end
    if (status_frames != expected_frames) begin
      fail($sformatf("frame_out counted %0d, expected %0d", status_frames, expected_frames));
    end
    if (status_truncations != expected_truncations) begin
      fail($sformatf("truncations %0d, expected %0d", status_truncations, expected_truncations));
    end
    if (status_dropped != expected_dropped) begin
      fail($sformatf("dropped beats %0d, expected %0d", status_dropped, expected_dropped));
    end
    if (fifo.truncations == 0 || fifo.reset_closures == 0 || payload.dropped_beats == 0 || payload.early_closes == 0) begin
      fail("a case was not reached: truncation, reset closure, dropped block or early close");
    end
    $display("frames %0d, port beats %0d, truncations %0d, reset closures %0d, dropped %0d",
             payload.frames, port_beats, fifo.truncations, fifo.reset_closures, status_dropped);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
