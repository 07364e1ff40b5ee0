// Assertions bound into the decoder: store invariant, flip exclusion and drain order.
module cfec_decoder_checker
  import cfec_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               fill_valid,
    input logic   [               3:0]        fill_write_index,
    input soft_t  [ROWS_PER_WRITE-1:0][N-1:0] fill_rows,
    input slot_t                              fill_slot,
    input logic                               clear,
    input store_t                             clear_store,
    input store_t                             accumulator_store,
    input logic   [3:0]                       slot_index,
    input logic   [     BANKS-1:0][ENGINE_LANES-1:0] own_valid,
    input store_t [     BANKS-1:0]             own_store,
    input logic   [    FLIP_PORTS-1:0]        cross_valid,
    input store_t [    FLIP_PORTS-1:0]        cross_store,
    input logic   [    FLIP_PORTS-1:0]        flip_valid,
    input slot_t  [    FLIP_PORTS-1:0]        flip_slot,
    input row_t   [    FLIP_PORTS-1:0]        flip_row,
    input row_t   [    FLIP_PORTS-1:0]        flip_column,
    input synd_t  [        STORES-1:0][N-1:0] stores,
    input logic                               advance,
    input logic                               drain_start,
    input slot_t                              drain_slot,
    input logic                               drain_valid,
    input logic   [               3:0]        drain_row_group
);

  // Every entry is recomputed each clock in the small builds. At full size one
  // entry per store is recomputed per clock, in turn.
  localparam int ENTRIES_PER_CLOCK = (N <= 32) ? N : 1;
  localparam int COMMIT_DELAY = DECODE_DEPTH + 1;  // read slot to the clock its flips land
  localparam int NEVER = -1000;

  logic started = 1'b0;

  // The model below is updated in place, port by port, within one clock
  /* verilator lint_off BLKSEQ */

  // MODEL OF THE WINDOW AS THE STORE SEES IT
  // Coverage follows the rows filled since each store was last cleared.
  logic [SLOTS-1:0][N-1:0][N-1:0] window_bits;
  logic [STORES-1:0][N-1:0] covered_older;
  logic [STORES-1:0][N-1:0] covered_newer;
  synd_t [STORES-1:0][N-1:0] discarded;  // bank 0 crossing updates the retiring store never took
  int last_flip_read[SLOTS][N][N];
  int slot_count;
  int check_entry;
  int clock;
  int fill_clock[WRITES_PER_BLOCK];  // fills of the draining slot since its drain started
  slot_t draining_slot;
  logic drain_seen;

  function automatic synd_t expected_syndrome(input int store, input int entry);
    synd_t value;
    int older;
    value = '0;
    older = (store + SLOTS - 1) % SLOTS;
    for (int row = 0; row < N; row++) begin
      if (covered_older[store][row] && window_bits[older][row][entry]) begin
        value ^= POSITION_SYNDROMES[row];
      end
    end
    if (covered_newer[store][entry]) begin
      for (int column = 0; column < N; column++) begin
        if (window_bits[store][entry][column]) value ^= POSITION_SYNDROMES[N+column];
      end
    end
    return value ^ discarded[store][entry];
  endfunction

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      covered_older = '0;
      covered_newer = '0;
      for (int store = 0; store < STORES; store++) discarded[store] = '0;
      slot_count = 0;
      check_entry = 0;
      clock = 0;
      drain_seen = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int row = 0; row < N; row++) begin
          for (int column = 0; column < N; column++) begin
            last_flip_read[slot][row][column] = NEVER;
          end
        end
      end
    end else if (started) begin
      int read_slot;

      // STORE INVARIANT
      for (int store = 0; store < STORES; store++) begin
        for (int step = 0; step < ENTRIES_PER_CLOCK; step++) begin
          int entry;
          synd_t expected;
          entry = (check_entry + step) % N;
          expected = expected_syndrome(store, entry);
          a_store_matches_window :
          assert (stores[store][entry] == expected)
          else
            $error(
                "store %0d entry %0d holds %h, the window gives %h",
                store,
                entry,
                stores[store][entry],
                expected
            );
        end
      end
      check_entry = (check_entry + ENTRIES_PER_CLOCK) % N;

      // FLIP EXCLUSION
      read_slot   = slot_count - COMMIT_DELAY;
      for (int port = 0; port < FLIP_PORTS; port++) begin
        if (flip_valid[port]) begin
          for (int other = port + 1; other < FLIP_PORTS; other++) begin
            a_one_flip_per_bit :
            assert (!(flip_valid[other] && flip_slot[other] == flip_slot[port]
                && flip_row[other] == flip_row[port] && flip_column[other] == flip_column[port]))
            else $error("ports %0d and %0d flip one bit in one clock", port, other);
          end
          a_no_overlapping_flips :
          assert (read_slot - last_flip_read[flip_slot[port]][flip_row[port]][flip_column[port]]
                  >= COMMIT_DELAY)
          else
            $error(
                "slot %0d row %0d column %0d flipped by decodes read %0d and %0d",
                flip_slot[port],
                flip_row[port],
                flip_column[port],
                last_flip_read[flip_slot[port]][flip_row[port]][flip_column[port]],
                read_slot
            );
          last_flip_read[flip_slot[port]][flip_row[port]][flip_column[port]] = read_slot;
          window_bits[flip_slot[port]][flip_row[port]][flip_column[port]] ^= 1'b1;

          // A bank 0 column-part flip of W0 changes a row that the retiring
          // store still covers until its clear, and its crossing update is
          // discarded
          if (port >= flip_port(0, FLIP_COLUMN_PART, 0) && port < flip_port(1, FLIP_ROW_PART, 0)
              && covered_newer[flip_slot[port]][flip_row[port]]) begin
            discarded[flip_slot[port]][flip_row[port]] ^=
                POSITION_SYNDROMES[N+int'(flip_column[port])];
          end
        end
      end
      if (advance) slot_count++;

      // COMMIT TARGETS
      // Commits land in issue slots only. The retiring store takes none from
      // its check at RETIRE_SLOT on, since the clear would drop it, and the
      // column accumulator takes none at all.
      for (int port = 0; port < FLIP_PORTS; port++) begin
        if (cross_valid[port]) begin
          a_commit_in_slot :
          assert (advance)
          else $error("crossing port %0d commits outside an issue slot", port);
          a_commit_before_check :
          assert (!(cross_store[port] == clear_store && slot_index >= 4'(RETIRE_SLOT)))
          else $error("crossing port %0d commits into the retired store %0d", port,
                      cross_store[port]);
          a_commit_not_accumulator :
          assert (cross_store[port] != accumulator_store)
          else $error("crossing port %0d commits into the column accumulator %0d", port,
                      cross_store[port]);
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (|own_valid[bank]) begin
          a_own_in_slot :
          assert (advance)
          else $error("bank %0d commits outside an issue slot", bank);
          a_own_before_check :
          assert (!(own_store[bank] == clear_store && slot_index >= 4'(RETIRE_SLOT)))
          else $error("bank %0d commits into the retired store %0d", bank, own_store[bank]);
          a_own_not_accumulator :
          assert (own_store[bank] != accumulator_store)
          else $error("bank %0d commits into the column accumulator %0d", bank, own_store[bank]);
        end
      end

      // DRAIN AHEAD OF FILL
      // The window takes a row write in the clock after it arrives and clears
      // the row's flip states then, and the drain reads a row group's flip
      // states in the clock before it shows the group. A fill of the draining
      // slot is therefore in time when it arrives no earlier than two clocks
      // before the drain shows its row group.
      clock++;
      if (drain_valid && drain_seen && fill_clock[drain_row_group] != NEVER) begin
        a_drain_ahead_of_fill :
        assert (fill_clock[drain_row_group] >= clock - 2)
        else
          $error(
              "fill of row group %0d into slot %0d %0d clocks before the drain read it",
              drain_row_group,
              draining_slot,
              clock - 2 - fill_clock[drain_row_group]
          );
      end
      if (drain_start) begin
        drain_seen = 1'b1;
        draining_slot = drain_slot;
        for (int group = 0; group < WRITES_PER_BLOCK; group++) fill_clock[group] = NEVER;
      end
      if (fill_valid && drain_seen && fill_slot == draining_slot
          && fill_clock[fill_write_index] == NEVER) begin
        fill_clock[fill_write_index] = clock;
      end

      // FILL AND CLEAR
      if (clear) begin
        covered_older[clear_store] = '0;
        covered_newer[clear_store] = '0;
        discarded[clear_store] = '0;
      end
      if (fill_valid) begin
        for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
          int row;
          row = int'(fill_write_index) * ROWS_PER_WRITE + offset;
          for (int column = 0; column < N; column++) begin
            window_bits[fill_slot][row][column] = fill_rows[offset][column][SOFT_W-1];
            last_flip_read[fill_slot][row][column] = NEVER;
          end
          covered_newer[fill_slot][row] = 1'b1;
          covered_older[slot_t'(fill_slot+slot_t'(1))][row] = 1'b1;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

bind cfec_decoder cfec_decoder_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fill_valid      (fill.valid),
    .fill_write_index(fill.write_index),
    .fill_rows       (fill.rows),
    .fill_slot       (window_control.fill_slot),
    .clear           (store_control.clear),
    .clear_store     (store_control.clear_store),
    .accumulator_store(store_control.accumulator_store),
    .slot_index      (issue.slot_index),
    .own_valid       (commit.own_valid),
    .own_store       (commit.own_store),
    .cross_valid     (commit.cross_valid),
    .cross_store     (commit.cross_store),
    .flip_valid      (flips.valid),
    .flip_slot       (flips.slot),
    .flip_row        (flips.row),
    .flip_column     (flips.column),
    .stores          (u_store.stores),
    .advance         (issue.advance),
    .drain_start     (window_control.drain_start),
    .drain_slot      (window_control.drain_slot),
    .drain_valid     (drain.valid),
    .drain_row_group (drain.row_group)
);
