// Slot-level reference of the arbitration rules and the random candidates.
package cfec_arbiter_reference;
  import cfec_pkg::*;

  localparam int BANK_LANES = ENGINE_LANES;
  localparam int READS = 3000;

  typedef struct {
    bit       valid;
    bit       decoded;
    synd_t    syndrome;
    bit [1:0] flip_valid;
    bit [1:0] row_part;
    int       offset[2];
  } lane_read_t;

  typedef struct {
    lane_read_t lane[BANKS][BANK_LANES];
    bit [BANKS-1:0] bank_read;
    bit touched[BANKS][BANK_LANES];
    int slot_index;
    int tile;
    int base;  // store of pair 0
    bit granted[BANKS][BANK_LANES];
  } read_t;

  class arbiter_model;
    read_t reads[READS];

    // Loop bounds are variables so that the simulator keeps the loops
    int banks;
    int lanes;
    int ports;
    int stale_early_drops;
    int stale_late_drops;
    int stale_two_drops;  // by the commit landing at t+9
    int stale_one_drops;  // by the commit landing at t+10
    int stale_shift_drops;
    int budget_kept_drops;  // late drops in a bank whose budget turned a lane away
    int budget_drops;
    int same_slot_drops;

    // STIMULUS
    // Flip offsets are drawn mostly from the tile of this read and of the next
    // two, where the same-slot rule and the late stale rule can meet them.
    int valid_percent;
    int row_percent;
    int touched_percent;

    function new();
      banks = BANKS;
      lanes = BANK_LANES;
      ports = FLIP_PORTS;
    endfunction

    function int draw_offset(int tile);
      int choice;
      choice = $urandom_range(99);
      if (choice < 40) return tile * BANK_LANES + $urandom_range(BANK_LANES - 1);
      if (choice < 60) return ((tile + 1) % TILES) * BANK_LANES + $urandom_range(BANK_LANES - 1);
      if (choice < 80) return ((tile + 2) % TILES) * BANK_LANES + $urandom_range(BANK_LANES - 1);
      return $urandom_range(N - 1);
    endfunction

    function void draw_read(int number);
      read_t read;
      read.slot_index = number % ISSUE_SLOTS;
      read.tile = number % TILES;
      read.base = (number / ISSUE_SLOTS) % STORES;
      for (int bank = 0; bank < banks; bank++) begin
        read.bank_read[bank] = $urandom_range(99) < 90;
        for (int lane = 0; lane < lanes; lane++) begin
          lane_read_t decode;
          decode.valid = $urandom_range(99) < valid_percent;
          decode.decoded = decode.valid || $urandom_range(99) < 20;
          decode.syndrome = synd_t'({$urandom(), $urandom()});
          decode.flip_valid = '0;
          decode.row_part = '0;
          decode.offset = '{0, 0};
          if (decode.valid) begin
            decode.flip_valid = $urandom_range(99) < 70 ? 2'b11 : 2'b01;
            for (int index = 0; index < 2; index++) begin
              decode.row_part[index] = $urandom_range(99) < row_percent;
              decode.offset[index] = draw_offset(read.tile);
            end
            if (decode.row_part[0] == decode.row_part[1] && decode.offset[0] == decode.offset[1]) begin
              decode.offset[1] = (decode.offset[1] + 1) % N;
            end
          end
          read.lane[bank][lane] = decode;
          read.touched[bank][lane] = $urandom_range(99) < touched_percent;
          read.granted[bank][lane] = 1'b0;
        end
      end
      reads[number] = read;
    endfunction

    // REFERENCE
    // Rule 3: the granted decodes of the reads one and two slots earlier land
    // their updates at the end of slots t+10 and t+9. Stores are compared by
    // number, so that a shift between the two reads needs no special case.
    function bit hit_late(int number, int distance, int bank, int lane);
      read_t earlier;
      int store;
      int entry;
      if (number < distance) return 1'b0;
      earlier = reads[number-distance];
      store = (reads[number].base + bank) % STORES;
      entry = reads[number].tile * BANK_LANES + lane;
      for (int source = 0; source < banks; source++) begin
        for (int source_lane = 0; source_lane < lanes; source_lane++) begin
          if (!earlier.granted[source][source_lane]) continue;
          if ((earlier.base + source) % STORES == store &&
              earlier.tile * BANK_LANES + source_lane == entry)
            return 1'b1;
          for (int index = 0; index < 2; index++) begin
            int target;
            if (!earlier.lane[source][source_lane].flip_valid[index]) continue;
            if (earlier.lane[source][source_lane].offset[index] != entry) continue;
            // Row part updates pair source+1, column part pair source-1
            if (earlier.lane[source][source_lane].row_part[index]) target = source + 1;
            else if (source == 0) continue;
            else target = source - 1;
            if ((earlier.base + target) % STORES == store) return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    function void arbitrate(int number);
      bit left[BANKS][BANK_LANES];
      for (int bank = 0; bank < banks; bank++) begin
        int row_used;
        int column_used;
        bit budget_dropped;
        row_used = 0;
        column_used = 0;
        budget_dropped = 1'b0;
        for (int lane = 0; lane < lanes; lane++) begin
          lane_read_t decode;
          int row_need;
          int column_need;
          bit late_two;
          bit late_one;
          decode = reads[number].lane[bank][lane];
          left[bank][lane] = 1'b0;
          if (!decode.valid || !reads[number].bank_read[bank]) continue;

          // Rule 1
          if (reads[number].touched[bank][lane]) begin
            stale_early_drops++;
            continue;
          end

          // Rule 2
          row_need = 0;
          column_need = 0;
          for (int index = 0; index < 2; index++) begin
            if (decode.flip_valid[index] && decode.row_part[index]) row_need++;
            if (decode.flip_valid[index] && !decode.row_part[index]) column_need++;
          end
          if (row_used + row_need > COMMIT_BUDGET || column_used + column_need > COMMIT_BUDGET) begin
            budget_drops++;
            budget_dropped = 1'b1;
            continue;
          end
          row_used += row_need;
          column_used += column_need;

          // Rule 3, whose drops keep their budget
          late_two = hit_late(number, 2, bank, lane);
          late_one = hit_late(number, 1, bank, lane);
          if (late_two || late_one) begin
            stale_late_drops++;
            if (late_two) stale_two_drops++;
            if (late_one) stale_one_drops++;
            if (reads[number].slot_index < (late_two ? 2 : 1)) stale_shift_drops++;
            if (budget_dropped) budget_kept_drops++;
            continue;
          end
          left[bank][lane] = 1'b1;
        end
      end

      // Rule 4 against the decodes of the bank below left by rules 1 to 3
      for (int bank = 0; bank < banks; bank++) begin
        for (int upper = 0; upper < lanes; upper++) begin
          bit kept;
          int upper_entry;
          kept = left[bank][upper];
          upper_entry = reads[number].tile * BANK_LANES + upper;
          if (kept && bank > 0) begin
            for (int lower = 0; lower < lanes; lower++) begin
              lane_read_t below;
              lane_read_t above;
              int lower_entry;
              if (!left[bank-1][lower]) continue;
              below = reads[number].lane[bank-1][lower];
              above = reads[number].lane[bank][upper];
              lower_entry = reads[number].tile * BANK_LANES + lower;
              for (int index = 0; index < 2; index++) begin
                if (below.flip_valid[index] && below.row_part[index] &&
                    below.offset[index] == upper_entry)
                  kept = 1'b0;
                if (above.flip_valid[index] && !above.row_part[index] &&
                    above.offset[index] == lower_entry)
                  kept = 1'b0;
              end
            end
            if (!kept) same_slot_drops++;
          end
          reads[number].granted[bank][upper] = kept;
        end
      end
    endfunction

  endclass

endpackage
