// Decoder smoke test on braid-coded blocks from an independent C encoder.
module cfec_decoder_smoke_tb;
  import cfec_pkg::*;

  import "DPI-C" function void cfec_smoke_init(
    input int side,
    input int seed
  );
  import "DPI-C" function void cfec_smoke_encode(input int index);
  import "DPI-C" function int cfec_smoke_bit(
    input int index,
    input int row,
    input int column
  );
  import "DPI-C" function int cfec_smoke_random(input int range);

  localparam int WINDOW_BLOCKS = 7;  // blocks still inside when the input stops
  localparam int FIRST_ERROR_BLOCK = 2;
  localparam int TIMEOUT_CLOCKS = 200;
  localparam logic [MAG_W-1:0] STRONG = 2'd3;
  localparam logic [MAG_W-1:0] WEAK = 2'd1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cfec_fill_if fill ();
  cfec_cfg_if cfg ();
  cfec_drain_if drain ();
  cfec_block_if block ();

  logic [$clog2(ENGINES+1)-1:0] engine_decodes;
  logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes;

  cfec_decoder u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill          (fill),
      .cfg           (cfg),
      .drain         (drain),
      .block         (block),
      .engine_decodes(engine_decodes),
      .flip_writes   (flip_writes)
  );

  // SETTINGS
  int seed;
  int block_count;
  int errors_per_block;
  int gap_clocks;
  int gate_enable;
  int failures;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", block_count)) block_count = 40;
    if (!$value$plusargs("errors=%d", errors_per_block)) errors_per_block = 0;
    if (!$value$plusargs("gaps=%d", gap_clocks)) gap_clocks = 0;
    if (!$value$plusargs("gate=%d", gate_enable)) gate_enable = 1;
  end

  // ERROR MASKS
  // Injected errors are weak, so the decoder may flip them, and everything
  // else is strong.
  localparam int HISTORY = 16;  // blocks the encoder keeps

  logic [N-1:0] error_mask[HISTORY][N];
  int errors_sent;

  function automatic void plan_errors(input int index);
    for (int row = 0; row < N; row++) begin
      error_mask[index%HISTORY][row] = '0;
    end
    if (index >= FIRST_ERROR_BLOCK && index < block_count) begin
      for (int error = 0; error < errors_per_block; error++) begin
        row_t row;
        row_t column;
        row = row_t'(cfec_smoke_random(N));
        column = row_t'(cfec_smoke_random(N));
        errors_sent += int'(!error_mask[index%HISTORY][row][column]);
        error_mask[index%HISTORY][row][column] = 1'b1;
      end
    end
  endfunction

  // FILL
  task automatic idle_fill();
    fill.valid <= 1'b0;
    fill.block_start <= 1'b0;
    fill.frame_start <= 1'b0;
    fill.erased <= 1'b0;
    fill.discontinuity <= 1'b0;
    fill.frame_missed <= 1'b0;
    fill.three_core <= 1'b0;
    fill.flush <= 1'b0;
  endtask

  task automatic send_block(input int index);
    cfec_smoke_encode(index);
    plan_errors(index);
    for (int write = 0; write < WRITES_PER_BLOCK; write++) begin
      soft_t [ROWS_PER_WRITE-1:0][N-1:0] rows;
      for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
        int row;
        row = write * ROWS_PER_WRITE + offset;
        for (int column = 0; column < N; column++) begin
          logic error;
          error = error_mask[index%HISTORY][row][column];
          rows[offset][column] = {
            cfec_smoke_bit(index, row, column) != 0 ^ error, error ? WEAK : STRONG
          };
        end
      end
      fill.valid <= 1'b1;
      fill.rows <= rows;
      fill.write_index <= 4'(write);
      fill.block_start <= write == 0;
      fill.frame_start <= write == 0 && index % BLOCKS_PER_FRAME == 0;
      fill.erased <= 1'b0;
      fill.discontinuity <= 1'b0;
      @(posedge clk);
    end
    if (gap_clocks > 0) begin
      idle_fill();
      repeat (gap_clocks) @(posedge clk);
    end
  endtask

  // DRAIN CHECK
  int drained;
  int flagged_blocks;
  int corrected_bits;
  logic current_flagged;
  longint decode_total;
  longint flip_total;

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        decode_total += longint'(engine_decodes);
        flip_total += longint'(flip_writes);

        if (drain.valid) begin
          logic flagged;
          flagged = current_flagged;
          if (drain.row_group == '0) begin
            if (!block.valid) begin
              $error("no block descriptor with the first row group of block %0d", drained);
              failures++;
            end
            flagged = block.flagged;
            current_flagged <= block.flagged;
            if (block.flagged) flagged_blocks++;
            if (block.flagged && drained != 0) begin
              $display("block %0d drained flagged", drained);
            end
            if (!block.flagged && drained == 0) begin
              $error("block 0 carries the start mark but is not flagged");
              failures++;
            end
          end

          for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
            int row;
            row = int'(drain.row_group) * ROWS_PER_WRITE + offset;
            for (int column = 0; column < N; column++) begin
              logic expected;
              expected = cfec_smoke_bit(drained, row, column) != 0;
              if (error_mask[drained%HISTORY][row][column] && drain.flips[offset][column]) begin
                corrected_bits++;
              end
              if (!flagged && drain.bits[offset][column] != expected) begin
                $error("block %0d row %0d column %0d: got %0b, sent %0b", drained, row, column,
                       drain.bits[offset][column], expected);
                failures++;
              end
            end
          end

          if (drain.row_group == 4'(WRITES_PER_BLOCK - 1)) begin
            drained++;
          end
        end
      end
    end

  // SEQUENCE
  initial begin
    failures = 0;
    errors_sent = 0;
    drained = 0;
    flagged_blocks = 0;
    corrected_bits = 0;
    current_flagged = 1'b0;
    decode_total = 0;
    flip_total = 0;

    cfg.gate_enable = gate_enable != 0;
    cfg.rel_threshold = 2'd3;
    fill.rel_threshold = 2'd3;
    cfg.three_core = 1'b0;
    cfec_smoke_init(N, seed);

    rst_n = 1'b0;
    idle_fill();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int index = 0; index < block_count + WINDOW_BLOCKS + 1; index++) begin
      send_block(index);
    end
    idle_fill();
    repeat (TIMEOUT_CLOCKS) @(posedge clk);


    if (drained < block_count) begin
      $error("only %0d of %0d blocks drained", drained, block_count);
      failures++;
    end
    if (errors_per_block <= 1 && flagged_blocks != 1) begin
      $error("%0d blocks flagged, expected only the first", flagged_blocks);
      failures++;
    end

    $display(
        "N=%0d blocks %0d drained %0d flagged %0d errors %0d corrected %0d decodes %0d flips %0d",
        N, block_count, drained, flagged_blocks, errors_sent, corrected_bits, decode_total,
        flip_total);
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d failures", failures);
    end
    $finish;
  end

endmodule
