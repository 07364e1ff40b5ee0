module cfec_commit_arbiter_tb;
  import cfec_pkg::*;
  import cfec_arbiter_reference::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int DRAIN_READS = DECODE_DEPTH + 2;
  localparam int PHASE_READS = 500;

  logic clk;
  logic rst_n;

  cfec_issue_if issue ();
  cfec_candidate_if candidates[BANKS] ();
  cfec_flip_if flips ();
  cfec_commit_if commit ();

  logic [   $clog2(ENGINES+1)-1:0] engine_decodes;
  logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes;

  cfec_commit_arbiter u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue),
      .candidates    (candidates),
      .flips         (flips),
      .commit        (commit),
      .engine_decodes(engine_decodes),
      .flip_writes   (flip_writes)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  arbiter_model model;
  int errors;

  function automatic void fail(string text);
    errors++;
    if (errors < 30) $display("%t ERROR: %s", $time, text);
  endfunction

  // DRIVER
  // Inputs change just after an edge, so the design samples them at the next.
  task automatic drive_slot(int number);
    issue.advance = 1'b1;
    issue.slot_index = 4'(number % ISSUE_SLOTS);
    issue.tile = 3'(number % TILES);
    issue.bank_read = number < READS ? model.reads[number].bank_read : '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      issue.bank_store[bank] = store_t'((number / ISSUE_SLOTS) % STORES + bank);
      issue.bank_newer[bank] = '0;
      issue.bank_older[bank] = '0;
    end
  endtask

  lane_read_t arriving_lanes[BANKS][BANK_LANES];
  logic [BANKS-1:0][BANK_LANES-1:0] touched_now;

  // Candidates of read t are presented in slot t+8, touched flags in slot t+9
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < BANK_LANES; lane++) begin
        commit.lookup_touched[bank][lane] = touched_now[bank][lane];
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_candidates
    always_comb begin
      candidates[bank].tile = '0;
      candidates[bank].read_slot = '0;
      for (int lane = 0; lane < BANK_LANES; lane++) begin
        candidates[bank].valid[lane] = arriving_lanes[bank][lane].valid;
        candidates[bank].decoded[lane] = arriving_lanes[bank][lane].decoded;
        candidates[bank].syndrome[lane] = arriving_lanes[bank][lane].syndrome;
        for (int index = 0; index < 2; index++) begin
          candidates[bank].flip_valid[lane][index] = arriving_lanes[bank][lane].flip_valid[index];
          candidates[bank].position[lane][index] = pos_t'({
            arriving_lanes[bank][lane].row_part[index],
            row_t'(arriving_lanes[bank][lane].offset[index])
          });
        end
      end
    end
  end

  task automatic present(int number);
    lane_read_t idle_lane;
    idle_lane.valid = 1'b0;
    idle_lane.decoded = 1'b0;
    idle_lane.syndrome = '0;
    idle_lane.flip_valid = '0;
    idle_lane.row_part = '0;
    idle_lane.offset = '{0, 0};
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < BANK_LANES; lane++) begin
        int arriving;
        int checked;
        arriving = number - (DECODE_DEPTH - 3);
        checked = number - (DECODE_DEPTH - 2);
        if (arriving >= 0 && arriving < READS) begin
          arriving_lanes[bank][lane] = model.reads[arriving].lane[bank][lane];
        end else begin
          arriving_lanes[bank][lane] = idle_lane;
        end
        touched_now[bank][lane] = checked >= 0 && checked < READS ?
            model.reads[checked].touched[bank][lane] : 1'b0;
      end
    end
  endtask

  // CHECKS
  // The commit of read t is selected in slot t+11 and is on the ports in the
  // clock of the next issue slot.
  longint expected_flips [longint];
  longint expected_crosses [longint];
  longint expected_row_view [longint];
  longint expected_column_view [longint];
  int     decoded_count;

  function automatic longint flip_key(int slot, int row, int column);
    return (longint'(int'(slot % SLOTS)) * longint'(N) + longint'(row)) * longint'(N) + longint'(column);
  endfunction

  function automatic longint cross_key(int store, int entry);
    return longint'(int'(store % STORES)) * longint'(N) + longint'(entry);
  endfunction

  task automatic check_commit(int number);
    bit w0_expected;
    expected_flips.delete();
    expected_crosses.delete();
    expected_row_view.delete();
    expected_column_view.delete();
    w0_expected = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < BANK_LANES; lane++) begin
        bit expected;
        lane_read_t decode;
        expected = number >= 0 && number < READS && model.reads[number].granted[bank][lane];
        if (commit.own_valid[bank][lane] !== expected) begin
          fail($sformatf("read %0d bank %0d lane %0d own update %b, expected %b", number, bank,
                         lane, commit.own_valid[bank][lane], expected));
        end
        if (!expected) continue;
        decode = model.reads[number].lane[bank][lane];
        if (commit.own_syndrome[bank][lane] !== decode.syndrome) begin
          fail($sformatf("read %0d bank %0d lane %0d own syndrome differs", number, bank, lane));
        end
        for (int index = 0; index < 2; index++) begin
          int entry;
          int offset;
          int base;
          if (!decode.flip_valid[index]) continue;
          entry = model.reads[number].tile * BANK_LANES + lane;
          offset = decode.offset[index];
          base = model.reads[number].base;
          if (decode.row_part[index]) begin
            expected_flips[flip_key(base + bank, entry, offset)]++;
            expected_row_view[flip_key(base + bank, entry, offset)]++;
            expected_crosses[cross_key(base + bank + 1, offset)]++;
          end else begin
            expected_flips[flip_key(base + bank + SLOTS - 1, offset, entry)]++;
            expected_column_view[flip_key(base + bank + SLOTS - 1, offset, entry)]++;
            if (bank == 0) w0_expected = 1'b1;
            else expected_crosses[cross_key(base + bank + STORES - 1, offset)]++;
          end
        end
      end
      if (number >= 0 && number < READS && commit.own_store[bank] !== store_t'(model.reads[number].base + bank)) begin
        fail($sformatf("read %0d bank %0d own store %0d", number, bank, commit.own_store[bank]));
      end
    end

    for (int port = 0; port < model.ports; port++) begin
      if (flips.valid[port]) begin
        longint key;
        key = flip_key(int'(flips.slot[port]), int'(flips.row[port]), int'(flips.column[port]));
        if (!expected_flips.exists(key) || expected_flips[key] == 0) begin
          fail($sformatf("read %0d flip port %0d writes slot %0d row %0d column %0d unexpectedly",
                         number, port, flips.slot[port], flips.row[port], flips.column[port]));
        end else begin
          expected_flips[key]--;
        end
      end
      if (commit.cross_valid[port]) begin
        longint key;
        key = cross_key(int'(commit.cross_store[port]), int'(commit.cross_entry[port]));
        if (!expected_crosses.exists(key) || expected_crosses[key] == 0) begin
          fail($sformatf("read %0d cross port %0d updates store %0d entry %0d unexpectedly",
                         number, port, commit.cross_store[port], commit.cross_entry[port]));
        end else begin
          expected_crosses[key]--;
        end
      end
    end
    foreach (expected_flips[key]) begin
      if (expected_flips[key] != 0) fail($sformatf("read %0d flip %0d missing", number, key));
    end

    // Slot views
    // The window takes these instead of the ports, so they must hold the same
    // flips, row parts and column parts apart, in any order within a slot.
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        if (flips.row_flip_valid[slot][index]) begin
          longint key;
          key = flip_key(slot, int'(flips.row_flip_row[slot][index]),
                         int'(flips.row_flip_column[slot][index]));
          if (!expected_row_view.exists(key) || expected_row_view[key] == 0) begin
            fail($sformatf("read %0d slot %0d row-part view %0d holds an unexpected flip", number,
                           slot, index));
          end else begin
            expected_row_view[key]--;
          end
        end
        if (flips.column_flip_valid[slot][index]) begin
          longint key;
          key = flip_key(slot, int'(flips.column_flip_row[slot][index]),
                         int'(flips.column_flip_column[slot][index]));
          if (!expected_column_view.exists(key) || expected_column_view[key] == 0) begin
            fail($sformatf("read %0d slot %0d column-part view %0d holds an unexpected flip",
                           number, slot, index));
          end else begin
            expected_column_view[key]--;
          end
        end
      end
    end
    foreach (expected_row_view[key]) begin
      if (expected_row_view[key] != 0) begin
        fail($sformatf("read %0d row-part flip %0d missing from the slot views", number, key));
      end
    end
    foreach (expected_column_view[key]) begin
      if (expected_column_view[key] != 0) begin
        fail($sformatf("read %0d column-part flip %0d missing from the slot views", number, key));
      end
    end
    foreach (expected_crosses[key]) begin
      if (expected_crosses[key] != 0) fail($sformatf("read %0d crossing update %0d missing", number, key));
    end
    if (commit.w0_flip !== w0_expected) begin
      fail($sformatf("read %0d W0 flip %b, expected %b", number, commit.w0_flip, w0_expected));
    end
    if (w0_expected && commit.w0_slot !== slot_t'(model.reads[number].base + SLOTS - 1)) begin
      fail($sformatf("read %0d W0 slot %0d", number, commit.w0_slot));
    end
  endtask

  // Activity count of the decodes that arrived in the previous slot
  task automatic check_activity(int number);
    int expected;
    expected = 0;
    if (number >= 0 && number < READS) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < BANK_LANES; lane++) begin
          expected += int'(model.reads[number].bank_read[bank] && model.reads[number].lane[bank][lane].decoded);
        end
      end
    end
    if (int'(engine_decodes) != expected) begin
      fail($sformatf("read %0d engine decodes %0d, expected %0d", number, engine_decodes, expected));
    end
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int idle_percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    model = new();
    rst_n = 1'b0;
    issue.advance = 1'b0;
    issue.slot_index = '0;
    issue.tile = '0;
    issue.bank_read = '0;
    issue.bank_store = '0;
    issue.bank_newer = '0;
    issue.bank_older = '0;
    present(-DRAIN_READS);
    idle_percent = 0;

    // Phases from sparse to dense, with and without idle clocks
    for (int number = 0; number < READS; number++) begin
      int phase;
      phase = number / PHASE_READS;
      model.valid_percent = phase == 0 ? 15 : phase == 1 ? 40 : phase == 2 ? 80 : 60;
      model.row_percent = phase == 4 ? 90 : phase == 5 ? 10 : 50;
      model.touched_percent = phase == 3 ? 30 : 8;
      model.draw_read(number);
      model.arbitrate(number);
    end

    repeat (3) @(posedge clk);
    #0.2ns;
    rst_n = 1'b1;
    for (int number = 0; number < READS + DRAIN_READS; number++) begin
      idle_percent = number / PHASE_READS == 1 ? 30 : 0;
      drive_slot(number);
      present(number);
      #0.1ns;
      check_commit(number - DECODE_DEPTH - 1);
      @(posedge clk);
      #0.2ns;
      check_activity(number - (DECODE_DEPTH - 3));
      while ($urandom_range(99) < idle_percent) begin
        issue.advance = 1'b0;
        issue.bank_read = '0;
        #0.1ns;
        if (commit.own_valid != '0 || flips.valid != '0) fail("commit in an idle clock");
        @(posedge clk);
        #0.2ns;
      end
    end

    // Every rule must have dropped something, or the run proves nothing
    $display("N=%0d: %0d reads, drops: %0d touched, %0d budget, %0d late (%0d from t+9, %0d from t+10, %0d across a shift, %0d keeping budget), %0d same slot",
             N, READS, model.stale_early_drops, model.budget_drops, model.stale_late_drops, model.stale_two_drops,
             model.stale_one_drops, model.stale_shift_drops, model.budget_kept_drops, model.same_slot_drops);
    if (model.stale_early_drops == 0 || model.stale_two_drops == 0 || model.stale_one_drops == 0 ||
        model.stale_shift_drops == 0 || model.same_slot_drops == 0)
      fail("a drop rule was never reached");
    if (N == 128 && model.budget_kept_drops == 0) fail("no late drop after a budget drop at full size");
    if (N == 128 && model.budget_drops == 0) fail("no budget drop at full size");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
