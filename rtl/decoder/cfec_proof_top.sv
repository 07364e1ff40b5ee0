// Proof harness that drives the window memory and syndrome store from free inputs.
module cfec_proof_top
  import cfec_pkg::*;
#(
    localparam int DECODE_FLIPS = 2  // a t = 2 decode flips at most two positions
) (
    input logic clk,
    input logic rst_n,

    input logic              fill_request,
    input soft_t [    N-1:0] fill_soft,
    input logic  [MAG_W-1:0] rel_threshold,
    input logic              clear_request,
    input logic              drain_request,
    input logic              flush_request = 1'b0, // free in the proof, tied off in simulation

    input logic [BANKS-1:0]                          decode_request,
    input logic [BANKS-1:0][DECODE_FLIPS-1:0]        flip_request,
    input logic [BANKS-1:0][DECODE_FLIPS-1:0][M-1:0] flip_position,   // codeword position

    output synd_t [         BANKS-1:0][ENGINE_LANES-1:0]        read_syndromes,
    output logic  [        STORES-1:0]                          store_zero,
    output logic  [         BANKS-1:0][ENGINE_LANES-1:0]        lookup_touched,
    output logic  [         BANKS-1:0][ENGINE_LANES-1:0][N-1:0] row_marks,
    output logic  [         BANKS-1:0][ENGINE_LANES-1:0][N-1:0] column_marks,
    output logic                                                drain_valid,
    output logic  [               3:0]                          drain_row_group,
    output logic  [ROWS_PER_WRITE-1:0][           N-1:0]        drain_bits,
    output logic  [ROWS_PER_WRITE-1:0][           N-1:0]        drain_flips
);

  localparam int SLOT_COUNT_W = $clog2(ISSUE_SLOTS + 1);
  localparam int HELD_W = $clog2(SLOTS + 1);
  localparam int LATE_SLOTS = RETIRE_SLOT - 1;  // slots that apply commits of the last interval
  localparam int DRAIN_COUNT_W = $clog2(N + 1);

  // One decode lane per bank and one row per write keep every commit of a
  // slot on one entry per bank, which the mapping below relies on.
  if (ENGINE_LANES != 1 || ROWS_PER_WRITE != 1) begin : g_bad_size
    $error("cfec_proof_top: the proof build needs N = 8");
  end

  cfec_fill_if fill ();
  cfec_window_ctrl_if window_control ();
  cfec_store_ctrl_if store_control ();
  cfec_issue_if issue ();
  cfec_rel_if rel ();
  cfec_flip_if flips ();
  cfec_commit_if commit ();
  cfec_drain_if drain ();

  // BLOCK SEQUENCE
  slot_t                     block_slot;  // slot of the filling block n
  row_t                      rows_written;  // rows of block n written so far
  logic  [        SLOTS-1:0] held;  // slots that hold a completed block
  logic  [       HELD_W-1:0] blocks_done;  // blocks completed or passed over, saturating
  logic  [ SLOT_COUNT_W-1:0] slot_count;  // issue slot, ISSUE_SLOTS once past them
  logic                      retiring_cleared;
  logic                      drain_started;  // the leaving block has begun to drain
  logic                      drain_busy;
  slot_t                     drain_slot;
  logic  [DRAIN_COUNT_W-1:0] drain_rows;  // rows of drain_slot already read

  logic                      last_row;
  logic                      slots_done;
  logic                      clear_now;
  logic                      drain_start_now;
  logic  [DRAIN_COUNT_W-1:0] free_rows;
  logic                      fill_now;
  logic                      forced_shift;
  logic                      shift_next;
  slot_t                     leaving_slot;

  assign leaving_slot = block_slot + slot_t'(1);

  // A block occupies its slot until the drain has read it. Once the drain
  // moves on to another slot, the slot it left is free.
  assign free_rows = (blocks_done < HELD_W'(SLOTS) || drain_slot != block_slot)
      ? DRAIN_COUNT_W'(N) : drain_rows;

  assign last_row = rows_written == row_t'(N - 1);
  assign slots_done = slot_count >= SLOT_COUNT_W'(ISSUE_SLOTS - 1);

  // Late commits into the retiring store are applied up to slot
  // LATE_SLOTS - 1, so the clear and the drain wait for the retirement slot
  assign clear_now = rst_n && clear_request && !retiring_cleared
      && slot_count >= SLOT_COUNT_W'(RETIRE_SLOT);
  assign drain_start_now = rst_n && drain_request && !drain_started && !drain_busy
      && slot_count >= SLOT_COUNT_W'(RETIRE_SLOT) && held[leaving_slot];

  // A shift, by the write that completes a block or forced between blocks
  // without a write, waits until the interval has had all of its issue slots,
  // the retiring store is cleared and the leaving block has begun to drain.
  // A forced shift leaves the filling slot empty.
  logic shift_ready;

  assign shift_ready = slots_done && (retiring_cleared || clear_now)
      && (drain_started || !held[leaving_slot]);
  assign fill_now = rst_n && fill_request && DRAIN_COUNT_W'(rows_written) < free_rows
      && (!last_row || shift_ready);
  assign forced_shift = rst_n && flush_request && !fill_request && rows_written == '0
      && shift_ready;
  assign shift_next = (fill_now && last_row) || forced_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_slot       <= '0;
      rows_written     <= '0;
      held             <= '0;
      blocks_done      <= '0;
      slot_count       <= SLOT_COUNT_W'(ISSUE_SLOTS);
      retiring_cleared <= 1'b1;
    end else if (shift_next) begin
      block_slot         <= block_slot + slot_t'(1);
      rows_written       <= '0;
      held[block_slot]   <= !forced_shift;
      held[leaving_slot] <= 1'b0;
      blocks_done        <= blocks_done + HELD_W'(blocks_done < HELD_W'(SLOTS));
      slot_count         <= '0;
      retiring_cleared   <= 1'b0;
    end else begin
      rows_written     <= rows_written + row_t'(fill_now);
      slot_count       <= slot_count + SLOT_COUNT_W'(slot_count < SLOT_COUNT_W'(ISSUE_SLOTS));
      retiring_cleared <= retiring_cleared || clear_now;
    end
  end

  // DRAIN
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_started <= 1'b0;
      drain_busy    <= 1'b0;
      drain_slot    <= '0;
      drain_rows    <= '0;
    end else begin
      if (drain_start_now) begin
        drain_started <= 1'b1;
        drain_busy    <= 1'b1;
        drain_slot    <= block_slot + slot_t'(1);
        drain_rows    <= DRAIN_COUNT_W'(1);
      end else begin
        if (shift_next) drain_started <= 1'b0;
        if (drain_busy) begin
          drain_busy <= drain_rows + DRAIN_COUNT_W'(1) < DRAIN_COUNT_W'(N);
          drain_rows <= drain_rows + DRAIN_COUNT_W'(1);
        end
      end
    end
  end

  // FILL
  assign fill.valid = fill_now;
  assign fill.rows[0] = fill_soft;
  assign fill.write_index = 4'(rows_written);
  assign fill.block_start = rows_written == '0;
  assign fill.frame_start = 1'b0;
  assign fill.erased = 1'b0;
  assign fill.discontinuity = 1'b0;
  assign fill.frame_missed = 1'b0;
  assign fill.three_core = 1'b0;
  assign fill.rel_threshold = rel_threshold;
  assign fill.flush = 1'b0;

  // ROLES
  assign window_control.fill_slot = block_slot;
  assign window_control.drain_start = drain_start_now;
  assign window_control.drain_slot = block_slot + slot_t'(1);

  assign store_control.leading_store = store_t'(block_slot);
  assign store_control.accumulator_store = store_t'(block_slot + slot_t'(1));
  assign store_control.clear = clear_now;
  assign store_control.clear_store = store_t'(block_slot + slot_t'(2));

  // READS
  // Pair b is (W(b), W(b+1)), read when both of its slots hold a block.
  always_comb begin
    issue.advance = rst_n && slot_count < SLOT_COUNT_W'(ISSUE_SLOTS);
    issue.slot_index = slot_count[3:0];
    issue.tile = slot_count[2:0];
    for (int bank = 0; bank < BANKS; bank++) begin
      issue.bank_older[bank] = block_slot + slot_t'(SLOTS + bank - BANKS - 1);
      issue.bank_newer[bank] = block_slot + slot_t'(SLOTS + bank - BANKS);
      issue.bank_store[bank] = store_t'(issue.bank_newer[bank]);
      issue.bank_read[bank] = issue.advance && held[issue.bank_older[bank]]
          && held[issue.bank_newer[bank]];
    end
  end

  // COMMITS
  // A decode is applied LATE_SLOTS slots after its read, one slot after its
  // commit slot. Commits applied in slots 0 to LATE_SLOTS - 1 were read in the
  // previous interval, whose roles were one block behind.
  logic                                 late;
  logic  [      3:0]                    read_slot_index;
  row_t                                 entry;
  slot_t [BANKS-1:0]                    older_slot;
  slot_t [BANKS-1:0]                    newer_slot;
  logic  [BANKS-1:0]                    decode_now;
  logic  [BANKS-1:0][COMMIT_BUDGET-1:0] row_flip;
  row_t  [BANKS-1:0][COMMIT_BUDGET-1:0] row_flip_column;
  logic  [BANKS-1:0][COMMIT_BUDGET-1:0] column_flip;
  row_t  [BANKS-1:0][COMMIT_BUDGET-1:0] column_flip_row;
  synd_t [BANKS-1:0]                    own_syndrome;

  assign late = slot_count < SLOT_COUNT_W'(LATE_SLOTS);
  assign read_slot_index = slot_count[3:0] + 4'(ISSUE_SLOTS - LATE_SLOTS);
  assign entry = row_t'(read_slot_index[2:0]);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      older_slot[bank] = block_slot + slot_t'(SLOTS + bank - BANKS - 1) - slot_t'(late);
      newer_slot[bank] = older_slot[bank] + slot_t'(1);
      decode_now[bank] = issue.advance && decode_request[bank] && held[older_slot[bank]]
          && held[newer_slot[bank]];
    end
  end

  // Flips of one slot never hit one bit twice. The two positions of a decode
  // differ. Across banks, bank b's row part and bank b+1's column part share
  // W(b+1), and they can only meet on its diagonal bit [entry][entry], where
  // the bank b+1 flip is dropped.
  logic [BANKS-1:0][DECODE_FLIPS-1:0] flip_kept;
  logic [BANKS-1:0][DECODE_FLIPS-1:0] flip_taken;
  logic [BANKS-1:0] diagonal_taken;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      flip_kept[bank][0] = decode_now[bank] && flip_request[bank][0];
      flip_kept[bank][1] = decode_now[bank] && flip_request[bank][1]
          && !(flip_kept[bank][0] && flip_position[bank][1] == flip_position[bank][0]);
      diagonal_taken[bank] = 1'b0;
      for (int flip = 0; flip < DECODE_FLIPS; flip++) begin
        if (flip_kept[bank][flip] && flip_position[bank][flip] == M'(N + int'(entry))) begin
          diagonal_taken[bank] = 1'b1;
        end
      end
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      for (int flip = 0; flip < DECODE_FLIPS; flip++) begin
        flip_taken[bank][flip] = flip_kept[bank][flip]
            && !(bank > 0 && diagonal_taken[bank-1] && flip_position[bank][flip] == M'(entry));
      end
    end
  end

  // Row-part flips take the row ports of their bank in order, and column-part
  // flips the column ports
  always_comb begin
    row_flip = '0;
    row_flip_column = '0;
    column_flip = '0;
    column_flip_row = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      int row_ports;
      int column_ports;
      row_ports = 0;
      column_ports = 0;
      for (int flip = 0; flip < DECODE_FLIPS; flip++) begin
        if (flip_taken[bank][flip] && int'(flip_position[bank][flip]) >= N) begin
          row_flip[bank][row_ports] = 1'b1;
          row_flip_column[bank][row_ports] = row_t'(flip_position[bank][flip]);
          row_ports++;
        end
        if (flip_taken[bank][flip] && int'(flip_position[bank][flip]) < N) begin
          column_flip[bank][column_ports] = 1'b1;
          column_flip_row[bank][column_ports] = row_t'(flip_position[bank][flip]);
          column_ports++;
        end
      end
    end
  end

  // The window takes the same flips merged by slot
  always_comb begin
    flips.tile = 3'(entry);
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        flips.row_flip_valid[slot][index] = 1'b0;
        flips.row_flip_row[slot][index] = '0;
        flips.row_flip_column[slot][index] = '0;
        flips.column_flip_valid[slot][index] = 1'b0;
        flips.column_flip_row[slot][index] = '0;
        flips.column_flip_column[slot][index] = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (newer_slot[bank] == slot_t'(slot) && row_flip[bank][index]) begin
            flips.row_flip_valid[slot][index] = 1'b1;
            flips.row_flip_row[slot][index] = entry;
            flips.row_flip_column[slot][index] = row_flip_column[bank][index];
          end
          if (older_slot[bank] == slot_t'(slot) && column_flip[bank][index]) begin
            flips.column_flip_valid[slot][index] = 1'b1;
            flips.column_flip_row[slot][index] = column_flip_row[bank][index];
            flips.column_flip_column[slot][index] = entry;
          end
        end
      end
    end
  end

  // A decode adds the syndrome it read to its own entry, which is the sum of
  // the contributions of the positions it flips
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      own_syndrome[bank] = '0;
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        if (row_flip[bank][index]) begin
          own_syndrome[bank] ^= POSITION_SYNDROMES[N+int'(row_flip_column[bank][index])];
        end
        if (column_flip[bank][index]) begin
          own_syndrome[bank] ^= POSITION_SYNDROMES[column_flip_row[bank][index]];
        end
      end
    end
  end

  always_comb begin
    commit.own_tile = entry;
    commit.lookup_parity = read_slot_index[3];
    commit.lookup_tile = entry;
    commit.w0_flip = |column_flip[0];
    commit.w0_slot = older_slot[0];
    for (int bank = 0; bank < BANKS; bank++) begin
      commit.own_valid[bank] = decode_now[bank];
      commit.own_syndrome[bank] = own_syndrome[bank];
      commit.own_store[bank] = store_t'(newer_slot[bank]);
      commit.lookup_store[bank] = store_t'(newer_slot[bank]);
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        int row_port;
        int column_port;
        row_port = flip_port(bank, FLIP_ROW_PART, index);
        column_port = flip_port(bank, FLIP_COLUMN_PART, index);

        // Row part: bit W(b+1)[entry][column], crossing into entry column of
        // the next store up, which is the leading store for bank 4
        flips.valid[row_port] = row_flip[bank][index];
        flips.slot[row_port] = newer_slot[bank];
        flips.row[row_port] = entry;
        flips.column[row_port] = row_flip_column[bank][index];
        commit.cross_valid[row_port] = row_flip[bank][index];
        commit.cross_store[row_port] = store_t'(newer_slot[bank] + slot_t'(1));
        commit.cross_entry[row_port] = row_flip_column[bank][index];
        commit.cross_syndrome[row_port] = POSITION_SYNDROMES[entry];

        // Column part: bit W(b)[row][entry], crossing into entry row of the
        // store below. Bank 0 has no pair below, so its crossing is dropped.
        flips.valid[column_port] = column_flip[bank][index];
        flips.slot[column_port] = older_slot[bank];
        flips.row[column_port] = column_flip_row[bank][index];
        flips.column[column_port] = entry;
        commit.cross_valid[column_port] = column_flip[bank][index] && bank != 0;
        commit.cross_store[column_port] = store_t'(older_slot[bank]);
        commit.cross_entry[column_port] = column_flip_row[bank][index];
        commit.cross_syndrome[column_port] = POSITION_SYNDROMES[N+int'(entry)];
      end
    end
  end

  // UNITS
  cfec_window u_window (
      .clk    (clk),
      .rst_n  (rst_n),
      .fill   (fill),
      .control(window_control),
      .issue  (issue),
      .rel    (rel),
      .flips  (flips),
      .drain  (drain)
  );

  cfec_synd_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill          (fill),
      .issue         (issue),
      .control       (store_control),
      .commit        (commit),
      .read_syndromes(read_syndromes)
  );

  assign store_zero = store_control.zero;
  assign lookup_touched = commit.lookup_touched;
  assign row_marks = rel.row_marks;
  assign column_marks = rel.col_marks;
  assign drain_valid = drain.valid;
  assign drain_row_group = drain.row_group;
  assign drain_bits = drain.bits;
  assign drain_flips = drain.flips;

endmodule
