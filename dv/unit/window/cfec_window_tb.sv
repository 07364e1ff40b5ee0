// Testbench of the window memory against a behavioural model of the eight slots.
module cfec_window_tb;
  import cfec_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int LOOKUP_DELAY = 7;  // read slot to marks, in issue slots
  localparam int DRAIN_LATENCY = 2;  // drain_start to row group 0, in clocks
  localparam int HISTORY = 64;  // issue slots remembered for lookups and commits
  localparam int BLOCKS_DEFAULT = 48;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  cfec_fill_if fill ();
  cfec_window_ctrl_if control ();
  cfec_issue_if issue ();
  cfec_rel_if rel ();
  cfec_flip_if flips ();
  cfec_drain_if drain ();

  cfec_window u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fill   (fill),
      .control(control),
      .issue  (issue),
      .rel    (rel),
      .flips  (flips),
      .drain  (drain)
  );

  // MODEL OF THE SLOTS
  bit model_hard[SLOTS][N][N];
  bit model_mark[SLOTS][N][N];
  bit model_flip[SLOTS][N][N];

  // SCHEDULE STATE
  typedef struct {
    logic [BANKS-1:0] read;
    int tile;
    int newer[BANKS];
    int older[BANKS];
  } request_t;

  typedef struct {
    longint due;
    int group;
    logic [ROWS_PER_WRITE-1:0][N-1:0] bits;
    logic [ROWS_PER_WRITE-1:0][N-1:0] flips;
  } drain_row_t;

  request_t history[HISTORY];
  drain_row_t expected_drain[$];

  int block;  // block being filled since the last reset
  int writes;  // writes of that block so far
  int slots;  // issue slots of the interval so far
  int issued;  // issue slots since the last reset
  bit shift_next;
  int advance_percent;
  int fill_percent;
  int flip_percent;
  longint cycle;

  int blocks_total;
  int blocks_wanted;
  int errors;
  int lookups_checked;
  int rows_checked;
  int flips_sent;
  int resets_done;
  int reset_at_block;

  function automatic int wrap_slot(input int value);
    return ((value % SLOTS) + SLOTS) % SLOTS;
  endfunction

  function automatic int random_below(input int limit);
    return int'($urandom % limit);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // IDLE INPUTS
  task automatic drive_idle();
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
    control.drain_start = 1'b0;
    issue.advance = 1'b0;
    issue.slot_index = '0;
    issue.tile = '0;
    issue.bank_read = '0;
    issue.bank_store = '0;
    flips.valid = '0;
    route_flips();
  endtask

  // Inputs during reset are random, and the window must not take them
  task automatic drive_noise();
    fill.valid = 1'(random_below(2));
    fill.write_index = 4'(random_below(16));
    control.fill_slot = slot_t'(random_below(SLOTS));
    control.drain_start = 1'(random_below(2));
    control.drain_slot = slot_t'(random_below(SLOTS));
    issue.advance = 1'(random_below(2));
    issue.bank_read = BANKS'($urandom);
    flips.valid = FLIP_PORTS'({$urandom, $urandom});
    for (int port = 0; port < FLIP_PORTS; port++) begin
      flips.slot[port] = slot_t'(random_below(SLOTS));
      flips.row[port] = row_t'(random_below(N));
      flips.column[port] = row_t'(random_below(N));
    end
    flips.tile = 3'(random_below(TILES));
    route_flips();
  endtask

  // The window takes the same flips merged by slot
  task automatic route_flips();
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        flips.row_flip_valid[slot][index] = 1'b0;
        flips.row_flip_row[slot][index] = '0;
        flips.row_flip_column[slot][index] = '0;
        flips.column_flip_valid[slot][index] = 1'b0;
        flips.column_flip_row[slot][index] = '0;
        flips.column_flip_column[slot][index] = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          int row_port;
          int column_port;
          row_port = flip_port(bank, FLIP_ROW_PART, index);
          column_port = flip_port(bank, FLIP_COLUMN_PART, index);
          if (flips.valid[row_port] && flips.slot[row_port] == slot_t'(slot)) begin
            flips.row_flip_valid[slot][index] = 1'b1;
            flips.row_flip_row[slot][index] = flips.row[row_port];
            flips.row_flip_column[slot][index] = flips.column[row_port];
          end
          if (flips.valid[column_port] && flips.slot[column_port] == slot_t'(slot)) begin
            flips.column_flip_valid[slot][index] = 1'b1;
            flips.column_flip_row[slot][index] = flips.row[column_port];
            flips.column_flip_column[slot][index] = flips.column[column_port];
          end
        end
      end
    end
  endtask

  // INTERVAL PACE
  task automatic choose_pace();
    case (random_below(
        3
    ))
      0: begin
        advance_percent = 100;
        fill_percent = 100;
      end
      1: begin
        advance_percent = 60 + random_below(40);
        fill_percent = 100;
      end
      default: begin
        advance_percent = 40 + random_below(60);
        fill_percent = 50 + random_below(50);
      end
    endcase
    flip_percent = random_below(60);
  endtask

  // ISSUE SLOT
  task automatic issue_slot();
    request_t request;
    request.tile = slots % TILES;
    for (int bank = 0; bank < BANKS; bank++) begin
      request.newer[bank] = wrap_slot(block - 5 + bank);
      request.older[bank] = wrap_slot(block - 6 + bank);
      request.read[bank] = block - 6 + bank >= 0 && random_below(10) != 0;
      issue.bank_newer[bank] = slot_t'(request.newer[bank]);
      issue.bank_older[bank] = slot_t'(request.older[bank]);
      issue.bank_store[bank] = store_t'(wrap_slot(block - 5 + bank));
    end
    issue.advance = 1'b1;
    issue.slot_index = 4'(slots);
    issue.tile = 3'(request.tile);
    issue.bank_read = request.read;
    history[issued%HISTORY] = request;

    if (slots == RETIRE_SLOT && block >= 7) begin
      control.drain_start = 1'b1;
      control.drain_slot  = slot_t'(wrap_slot(block - 7));
    end

    if (issued >= DECODE_DEPTH) begin
      drive_flips(history[(issued-DECODE_DEPTH)%HISTORY]);
    end
    if (issued >= LOOKUP_DELAY) begin
      check_marks(history[(issued-LOOKUP_DELAY)%HISTORY]);
    end

    slots++;
    issued++;
  endtask

  // COMMITTED FLIPS
  // Each reading bank flips bits of the row tile of its newer block and of the
  // column tile of its older block, never one bit twice in a clock.
  task automatic drive_flips(input request_t request);
    bit used[int];
    for (int port = 0; port < FLIP_PORTS; port++) begin
      flips.slot[port] = slot_t'(random_below(SLOTS));
      flips.row[port] = row_t'(random_below(N));
      flips.column[port] = row_t'(random_below(N));
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (!request.read[bank]) continue;
      for (int part = 0; part < 2; part++) begin
        for (int index = 0; index < COMMIT_BUDGET; index++) begin
          int port;
          int entry;
          int other;
          int slot;
          int row;
          int column;
          int key;
          if (random_below(100) >= flip_percent) continue;
          port = flip_port(bank, part, index);
          entry = request.tile * ENGINE_LANES + random_below(ENGINE_LANES);
          other = random_below(N);
          slot = part == FLIP_ROW_PART ? request.newer[bank] : request.older[bank];
          row = part == FLIP_ROW_PART ? entry : other;
          column = part == FLIP_ROW_PART ? other : entry;
          key = (slot * N + row) * N + column;
          if (used.exists(key)) continue;
          used[key] = 1'b1;
          flips.valid[port] = 1'b1;
          flips.slot[port] = slot_t'(slot);
          flips.row[port] = row_t'(row);
          flips.column[port] = row_t'(column);
          flips_sent++;
        end
      end
    end
    flips.tile = 3'(request.tile);
    route_flips();
  endtask

  // LOOKUP CHECK
  task automatic check_marks(input request_t request);
    for (int bank = 0; bank < BANKS; bank++) begin
      if (!request.read[bank]) continue;
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        logic [N-1:0] expected_row;
        logic [N-1:0] expected_column;
        row_t entry;
        entry = row_t'(request.tile * ENGINE_LANES + lane);
        for (int position = 0; position < N; position++) begin
          expected_row[position] = model_mark[request.newer[bank]][entry][position];
          expected_column[position] = model_mark[request.older[bank]][position][entry];
        end
        if (rel.row_marks[bank][lane] !== expected_row) begin
          fail($sformatf(
               "bank %0d lane %0d row marks %h, expected %h",
               bank,
               lane,
               rel.row_marks[bank][lane],
               expected_row
               ));
        end
        if (rel.col_marks[bank][lane] !== expected_column) begin
          fail($sformatf(
               "bank %0d lane %0d column marks %h, expected %h",
               bank,
               lane,
               rel.col_marks[bank][lane],
               expected_column
               ));
        end
        lookups_checked++;
      end
    end
  endtask

  // ROW WRITE
  task automatic fill_write();
    int erased_percent;
    erased_percent = block % 5 == 3 ? 50 : 5;
    fill.valid = 1'b1;
    fill.write_index = 4'(writes);
    fill.block_start = writes == 0;
    for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
      for (int column = 0; column < N; column++) begin
        soft_t soft_bit;
        soft_bit = soft_t'($urandom);
        if (random_below(100) < erased_percent) soft_bit = '0;
        fill.rows[offset][column] = soft_bit;
      end
    end
    writes++;
    if (writes == WRITES_PER_BLOCK) shift_next = 1'b1;
  endtask

  // MODEL UPDATE AT THE CLOCK EDGE
  task automatic update_model();
    if (fill.valid) begin
      slot_t slot;
      slot = control.fill_slot;
      for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
        row_t row;
        row = row_t'(int'(fill.write_index) * ROWS_PER_WRITE + offset);
        for (int column = 0; column < N; column++) begin
          soft_t soft_bit;
          soft_bit = fill.rows[offset][column];
          model_hard[slot][row][column] = soft_bit[SOFT_W-1];
          model_mark[slot][row][column] = fill.rel_threshold != 0
              && soft_bit[MAG_W-1:0] >= fill.rel_threshold;
          model_flip[slot][row][column] = 1'b0;
        end
      end
    end
    for (int port = 0; port < FLIP_PORTS; port++) begin
      if (flips.valid[port]) begin
        model_flip[flips.slot[port]][flips.row[port]][flips.column[port]] ^= 1'b1;
      end
    end
  endtask

  // Flip states are final in the clock of drain_start
  task automatic expect_drain();
    slot_t slot;
    slot = control.drain_slot;
    for (int group = 0; group < WRITES_PER_BLOCK; group++) begin
      drain_row_t row_group;
      row_group.due   = cycle + longint'(DRAIN_LATENCY) + longint'(group);
      row_group.group = group;
      for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
        for (int column = 0; column < N; column++) begin
          row_t row;
          row = row_t'(group * ROWS_PER_WRITE + offset);
          row_group.flips[offset][column] = model_flip[slot][row][column];
          row_group.bits[offset][column] = model_hard[slot][row][column]
              ^ model_flip[slot][row][column];
        end
      end
      expected_drain.push_back(row_group);
    end
  endtask

  // DRAIN CHECK
  task automatic check_drain();
    if (expected_drain.size() > 0 && expected_drain[0].due == cycle) begin
      drain_row_t row_group;
      row_group = expected_drain.pop_front();
      if (drain.valid !== 1'b1) begin
        fail($sformatf("drain row group %0d missing", row_group.group));
      end else begin
        if (int'(drain.row_group) != row_group.group) begin
          fail($sformatf("drain row group %0d, expected %0d", drain.row_group, row_group.group));
        end
        if (drain.bits !== row_group.bits) begin
          fail($sformatf("drain bits of row group %0d differ", row_group.group));
        end
        if (drain.flips !== row_group.flips) begin
          fail($sformatf("drain flips of row group %0d differ", row_group.group));
        end
        rows_checked++;
      end
    end else if (drain.valid !== 1'b0) begin
      fail("unexpected drain row group");
    end
  endtask

  // RESET
  task automatic restart();
    block = 0;
    writes = 0;
    slots = 0;
    issued = 0;
    shift_next = 1'b0;
    expected_drain.delete();
    choose_pace();
  endtask

  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    for (int clock = 0; clock < clocks; clock++) begin
      @(negedge clk);
      cycle++;
      drive_noise();
    end
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    restart();
  endtask

  // ONE CLOCK
  task automatic step();
    drive_idle();
    if (shift_next) begin
      shift_next = 1'b0;
      blocks_total++;
      block++;
      writes = 0;
      slots  = 0;
      choose_pace();
    end
    control.fill_slot = slot_t'(wrap_slot(block));
    if (random_below(64) == 0) fill.rel_threshold = 2'(random_below(4));

    if (slots < ISSUE_SLOTS && random_below(100) < advance_percent) begin
      issue_slot();
    end
    if (writes < WRITES_PER_BLOCK - 1
        || (writes == WRITES_PER_BLOCK - 1 && slots == ISSUE_SLOTS)) begin
      if (random_below(100) < fill_percent) fill_write();
    end

    check_drain();
    if (control.drain_start) expect_drain();
    update_model();
  endtask

  // WATCHDOG
  localparam longint WATCHDOG_CYCLES = 200_000;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks_wanted)) blocks_wanted = BLOCKS_DEFAULT;
    void'($urandom(seed));

    errors = 0;
    cycle = 0;
    blocks_total = 0;
    fill.rel_threshold = 2'd3;
    reset_at_block = blocks_wanted / 2 + random_below(4);
    drive_idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    restart();

    // The first clock after each reset carries a row write and an issue slot
    advance_percent = 100;
    fill_percent = 100;

    while (blocks_total < blocks_wanted || expected_drain.size() > 0) begin
      @(negedge clk);
      cycle++;
      step();
      if (resets_done == 0 && blocks_total == reset_at_block && writes == 7) begin
        resets_done++;
        apply_reset(2 + random_below(4));
        advance_percent = 100;
        fill_percent = 100;
        step();
      end
    end

    @(negedge clk);
    drive_idle();
    repeat (4) @(negedge clk);

    $display("window: N=%0d, %0d blocks, %0d lane lookups, %0d row groups, %0d flips, %0d resets",
             N, blocks_total, lookups_checked, rows_checked, flips_sent, resets_done);
    if (errors != 0 || lookups_checked == 0 || rows_checked == 0 || flips_sent == 0) begin
      $fatal(1, "window: FAIL with %0d errors", errors);
    end
    $display("window: PASS");
    $finish;
  end

endmodule
