// Two engine banks under random reads, reliability marks, gating and reset.
module cfec_engine_bank_tb;
  timeunit 1ns; timeprecision 1ps;
  import cfec_pkg::*;

  import "DPI-C" function int engine_ref_init(input int side);
  import "DPI-C" function void engine_ref_decide(
    input  int syndrome,
    output int decoded,
    output int accept,
    output int flips,
    output int first,
    output int second
  );
  import "DPI-C" function int engine_ref_syndrome(
    input int count,
    input int first,
    input int second,
    input int third
  );

  localparam int SLOTS_RUN = 12000;
  localparam int RESET_SLOT = SLOTS_RUN / 2;
  localparam int WATCHDOG_CYCLES = 3 * SLOTS_RUN + 1000;
  localparam int TESTED = 2;
  localparam int TESTED_BANK[TESTED] = '{0, BANKS - 1};
  localparam int SYNDROME_EDGES = 1;  // read edge to syndrome sample
  localparam int MARK_EDGES = 7;  // read edge to mark sample
  localparam int CANDIDATE_EDGES = 8;  // read edge to candidates shown

  logic                                 clk;
  logic                                 rst_n;
  logic  [TESTED-1:0]                   clock_enable;
  synd_t [TESTED-1:0][ENGINE_LANES-1:0] syndromes;

  cfec_issue_if issue ();
  cfec_rel_if rel ();
  cfec_candidate_if candidates[TESTED] ();

  cfec_engine_bank u_bank_first (
      .clk         (clk),
      .rst_n       (rst_n),
      .clock_enable(clock_enable[0]),
      .issue       (issue.follower),
      .bank_read   (issue.bank_read[TESTED_BANK[0]]),
      .syndromes   (syndromes[0]),
      .row_marks   (rel.row_marks[TESTED_BANK[0]]),
      .col_marks   (rel.col_marks[TESTED_BANK[0]]),
      .candidates  (candidates[0].bank)
  );

  cfec_engine_bank u_bank_last (
      .clk         (clk),
      .rst_n       (rst_n),
      .clock_enable(clock_enable[1]),
      .issue       (issue.follower),
      .bank_read   (issue.bank_read[TESTED_BANK[1]]),
      .syndromes   (syndromes[1]),
      .row_marks   (rel.row_marks[TESTED_BANK[1]]),
      .col_marks   (rel.col_marks[TESTED_BANK[1]]),
      .candidates  (candidates[1].bank)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // RECORDS OF EVERY ADVANCE EDGE
  typedef logic [N-1:0] marks_t;

  typedef struct {
    bit [TESTED-1:0] read;
    logic [2:0] tile;
    logic [3:0] slot_index;
    synd_t syndrome[TESTED][ENGINE_LANES];
    marks_t row_marks[TESTED][ENGINE_LANES];
    marks_t col_marks[TESTED][ENGINE_LANES];
  } record_t;

  record_t records[$];
  int edges;
  int cycles;
  int errors;
  int checks;
  int kept;
  int rejected;
  int slots;
  logic [3:0] next_slot;

  // Mostly codewords with a few errors, to reach every outcome
  function automatic synd_t random_syndrome();
    int kind;
    int positions[3];
    kind = $urandom_range(9, 0);
    positions[0] = $urandom_range(CW_LEN - 1, 0);
    do positions[1] = $urandom_range(CW_LEN - 1, 0); while (positions[1] == positions[0]);
    do
    positions[2] = $urandom_range(CW_LEN - 1, 0);
    while (positions[2] == positions[0] || positions[2] == positions[1]);
    case (kind)
      0, 1: return '0;
      2, 3: return synd_t'(engine_ref_syndrome(1, positions[0], 0, 0));
      4, 5, 6: return synd_t'(engine_ref_syndrome(2, positions[0], positions[1], 0));
      7: return synd_t'(engine_ref_syndrome(3, positions[0], positions[1], positions[2]));
      default: return synd_t'($urandom);
    endcase
  endfunction

  // About one position in eight is marked
  function automatic marks_t random_marks();
    marks_t marks;
    for (int word = 0; word < N; word += 32) begin
      marks[word+:32] = $urandom & $urandom & $urandom;
    end
    return marks;
  endfunction

  function automatic record_t new_record();
    record_t record;
    for (int bank = 0; bank < TESTED; bank++) begin
      record.read[bank] = ($urandom_range(3, 0) != 0);
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        record.syndrome[bank][lane]  = random_syndrome();
        record.row_marks[bank][lane] = random_marks();
        record.col_marks[bank][lane] = random_marks();
      end
    end
    return record;
  endfunction

  // CHECK
  // After k advance edges the candidates show the read of edge k-7.
  function automatic void check_bank(input int bank, input int index, input bit at_edge);
    logic [ENGINE_LANES-1:0] valid;
    logic [ENGINE_LANES-1:0] decoded;
    logic [ENGINE_LANES-1:0][1:0] flip_valid;
    synd_t [ENGINE_LANES-1:0] syndrome;
    pos_t [ENGINE_LANES-1:0][1:0] position;
    logic [2:0] tile;
    logic [3:0] read_slot;
    record_t record;

    case (bank)
      0: begin
        valid = candidates[0].valid;
        decoded = candidates[0].decoded;
        flip_valid = candidates[0].flip_valid;
        syndrome = candidates[0].syndrome;
        position = candidates[0].position;
        tile = candidates[0].tile;
        read_slot = candidates[0].read_slot;
      end
      default: begin
        valid = candidates[1].valid;
        decoded = candidates[1].decoded;
        flip_valid = candidates[1].flip_valid;
        syndrome = candidates[1].syndrome;
        position = candidates[1].position;
        tile = candidates[1].tile;
        read_slot = candidates[1].read_slot;
      end
    endcase

    if (index < 0 || !records[index].read[bank]) begin
      if (valid !== '0 || decoded !== '0 || flip_valid !== '0) begin
        errors++;
        $error("bank %0d edge %0d: candidates without a read", TESTED_BANK[bank], edges);
      end
      return;
    end

    record = records[index];
    if (at_edge) checks++;
    if (tile !== record.tile || read_slot !== record.slot_index) begin
      errors++;
      $error("bank %0d edge %0d: tile %0d slot %0d, expected %0d %0d", TESTED_BANK[bank], edges,
             tile, read_slot, record.tile, record.slot_index);
    end

    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      int ref_decoded;
      int ref_accept;
      int flips;
      int first;
      int second;
      int flip_position[2];
      bit marked;
      logic [1:0] expected_flip_valid;

      engine_ref_decide(int'(record.syndrome[bank][lane]), ref_decoded, ref_accept, flips, first,
                        second);
      flip_position[0] = first;
      flip_position[1] = second;
      marked = 1'b0;
      for (int flip = 0; flip < flips; flip++) begin
        if (flip_position[flip] >= N) begin
          marked |= record.row_marks[bank][lane][flip_position[flip]-N];
        end else begin
          marked |= record.col_marks[bank][lane][flip_position[flip]];
        end
      end
      if (ref_accept == 0 || marked) expected_flip_valid = 2'b00;
      else expected_flip_valid = (flips == 2) ? 2'b11 : 2'b01;

      if (at_edge && ref_accept != 0 && marked) rejected++;
      if (at_edge && expected_flip_valid != 2'b00) kept++;

      if (decoded[lane] !== ref_decoded[0] || valid[lane] !== (expected_flip_valid != 2'b00)
          || flip_valid[lane] !== expected_flip_valid
          || (ref_decoded != 0 && syndrome[lane] !== record.syndrome[bank][lane])
          || (expected_flip_valid[0] && position[lane][0] !== pos_t'(first))
          || (expected_flip_valid[1] && position[lane][1] !== pos_t'(second))) begin
        errors++;
        if (errors < 20) begin
          $error("bank %0d lane %0d syndrome 0x%0h: valid %b decoded %b flips %b at %0d %0d",
                 TESTED_BANK[bank], lane, record.syndrome[bank][lane], valid[lane], decoded[lane],
                 flip_valid[lane], position[lane][0], position[lane][1]);
          $error("  expected valid %b decoded %0d flips %b at %0d %0d",
                 expected_flip_valid != 2'b00, ref_decoded, expected_flip_valid, first, second);
        end
      end
    end
  endfunction

  // STIMULUS
  // Idle clocks carry random values that the banks must ignore. A bank clock
  // enable is high in its read slots and random elsewhere.
  task automatic drive_idle();
    issue.advance <= 1'b0;
    issue.slot_index <= 4'($urandom);
    issue.tile <= 3'($urandom);
    issue.bank_read <= BANKS'($urandom);
    clock_enable <= TESTED'($urandom);
    for (int bank = 0; bank < TESTED; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        syndromes[bank][lane] <= synd_t'($urandom);
        rel.row_marks[TESTED_BANK[bank]][lane] <= random_marks();
        rel.col_marks[TESTED_BANK[bank]][lane] <= random_marks();
      end
    end
  endtask

  task automatic drive_slot();
    record_t record;
    logic [BANKS-1:0] bank_read;
    record = new_record();
    record.slot_index = next_slot;
    record.tile = 3'(next_slot);
    next_slot = next_slot + 4'd1;
    records.push_back(record);

    bank_read = BANKS'($urandom);
    for (int bank = 0; bank < TESTED; bank++) begin
      bank_read[TESTED_BANK[bank]] = record.read[bank];
      clock_enable[bank] <= record.read[bank] || 1'($urandom);
    end
    issue.advance <= 1'b1;
    issue.slot_index <= record.slot_index;
    issue.tile <= record.tile;
    issue.bank_read <= bank_read;

    for (int bank = 0; bank < TESTED; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        if (edges >= SYNDROME_EDGES) begin
          syndromes[bank][lane] <= records[edges-SYNDROME_EDGES].syndrome[bank][lane];
        end else begin
          syndromes[bank][lane] <= synd_t'($urandom);
        end
        if (edges >= MARK_EDGES) begin
          rel.row_marks[TESTED_BANK[bank]][lane] <= records[edges-MARK_EDGES].row_marks[bank][lane];
          rel.col_marks[TESTED_BANK[bank]][lane] <= records[edges-MARK_EDGES].col_marks[bank][lane];
        end else begin
          rel.row_marks[TESTED_BANK[bank]][lane] <= random_marks();
          rel.col_marks[TESTED_BANK[bank]][lane] <= random_marks();
        end
      end
    end
  endtask

  // One process checks what the clock that ends now showed, counts the edge
  // and drives the next clock.
  bit in_reset;
  int reset_left;

  initial begin
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: bank test did not finish in %0d cycles", WATCHDOG_CYCLES);
        $fatal(1, "bank test failed: watchdog");
      end

      if (!in_reset) begin
        for (int bank = 0; bank < TESTED; bank++)
        check_bank(bank, edges - CANDIDATE_EDGES, issue.advance);
        if (issue.advance) edges++;
      end

      if (slots == RESET_SLOT && !in_reset) begin
        in_reset   = 1'b1;
        reset_left = 3;
        rst_n <= 1'b0;
      end

      if (in_reset) begin
        drive_idle();
        issue.advance <= 1'(reset_left % 2);
        clock_enable  <= '0;
        reset_left--;
        if (reset_left < 0) begin
          // The first clock after reset is a read slot
          in_reset = 1'b0;
          slots++;
          rst_n <= 1'b1;
          records.delete();
          edges = 0;
          drive_slot();
        end
      end else if ($urandom_range(3, 0) == 0) begin
        drive_idle();
      end else begin
        slots++;
        drive_slot();
      end
    end
  end

  initial begin
    int inconsistencies;
    errors = 0;
    checks = 0;
    kept = 0;
    rejected = 0;
    cycles = 0;
    edges = 0;
    slots = 0;
    next_slot = '0;
    in_reset = 1'b1;
    reset_left = 4;
    rst_n = 1'b0;
    clock_enable = '0;
    issue.advance = 1'b0;
    issue.slot_index = '0;
    issue.tile = '0;
    issue.bank_read = '0;
    issue.bank_store = '0;
    issue.bank_newer = '0;
    issue.bank_older = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      rel.row_marks[bank] = '0;
      rel.col_marks[bank] = '0;
    end
    syndromes = '0;

    inconsistencies = engine_ref_init(N);
    if (inconsistencies != 0) begin
      $fatal(1, "reference found %0d inconsistencies between the table and the patterns",
             inconsistencies);
    end

    wait (slots >= SLOTS_RUN);
    @(posedge clk);
    $display(
        "banks N=%0d: %0d bank reads checked, %0d candidates kept, %0d rejected by marks, %0d errors",
        N, checks, kept, rejected, errors);
    if (errors != 0 || kept == 0 || rejected == 0) $fatal(1, "bank test failed");
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
