// Commit arbiter: stale drops, flip budget and same-slot rule, then the commit ports.
module cfec_commit_arbiter
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

           cfec_issue_if.follower                               issue,
           cfec_candidate_if.arbiter                            candidates    [BANKS],
           cfec_flip_if.arbiter                                 flips,
           cfec_commit_if.arbiter                               commit,
    output logic                     [   $clog2(ENGINES+1)-1:0] engine_decodes,
    output logic                     [$clog2(FLIP_PORTS+1)-1:0] flip_writes
);

  localparam int PARTS = 2;
  localparam int COUNT_W = $clog2(COMMIT_BUDGET + 1);
  localparam int CONTEXT_STAGES = DECODE_DEPTH;

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic valid;
    logic row_part;  // bit of W(b+1), else of W(b)
    row_t offset;    // column of a row-part flip, row of a column-part flip
  } flip_t;

  typedef struct packed {
    logic valid;
    synd_t syndrome;
    flip_t [1:0] flip;
  } decode_t;

  typedef struct packed {
    count_t row;
    count_t column;
  } budget_t;

  typedef struct packed {
    store_t base;  // store of pair 0 at the read
    logic [2:0] tile;
    logic [3:0] slot_index;
  } context_t;

  typedef decode_t [BANKS-1:0][ENGINE_LANES-1:0] decode_array_t;
  typedef logic [BANKS-1:0][ENGINE_LANES-1:0] lane_mask_t;
  typedef logic [BANKS-2:0][ENGINE_LANES-1:0][ENGINE_LANES-1:0] pair_matrix_t;

  function automatic count_t part_need(input flip_t [1:0] flip, input logic row_part);
    count_t need;
    need = '0;
    for (int index = 0; index < 2; index++) begin
      if (flip[index].valid && flip[index].row_part == row_part) begin
        need = need + count_t'(1);
      end
    end
    return need;
  endfunction

  // READ CONTEXT
  // Decodes leave the engines without store or slot numbers, so the context of
  // each read travels alongside.
  localparam int READ_STAGES = CONTEXT_STAGES - 3;

  context_t [CONTEXT_STAGES-1:0] contexts;
  logic [READ_STAGES-1:0][BANKS-1:0] reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contexts <= '0;
      reads <= '0;
    end else if (issue.advance) begin
      contexts[0] <= '{
          base: issue.bank_store[0],
          tile: issue.tile,
          slot_index: issue.slot_index
      };
      reads[0] <= issue.bank_read;
      for (int stage = 1; stage < CONTEXT_STAGES; stage++) begin
        contexts[stage] <= contexts[stage-1];
      end
      for (int stage = 1; stage < READ_STAGES; stage++) begin
        reads[stage] <= reads[stage-1];
      end
    end
  end

  logic [BANKS-1:0] candidate_reads;  // reads of the candidates on the bank ports
  context_t check_context;
  logic [2:0] budget_tile;
  logic [3:0] budget_slot_index;
  context_t select_context;

  assign candidate_reads = reads[READ_STAGES-1];
  assign check_context = contexts[CONTEXT_STAGES-3];
  assign budget_tile = contexts[CONTEXT_STAGES-2].tile;
  assign budget_slot_index = contexts[CONTEXT_STAGES-2].slot_index;
  assign select_context = contexts[CONTEXT_STAGES-1];

  // A shift lies between reads one or two slots apart
  logic check_far_shift;  // check stage and select stage
  logic budget_far_shift;
  logic budget_near_shift;  // budget stage and select stage
  logic select_near_shift;

  assign check_far_shift   = check_context.slot_index < 4'd2;
  assign budget_far_shift  = budget_slot_index < 4'd2;
  assign budget_near_shift = budget_slot_index == '0;
  assign select_near_shift = select_context.slot_index == '0;

  // CANDIDATE CAPTURE
  decode_array_t arriving;
  logic [BANKS-1:0][ENGINE_LANES-1:0] arriving_decoded;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_capture
    always_comb begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        arriving[bank][lane].valid = candidates[bank].valid[lane] && candidate_reads[bank];
        arriving[bank][lane].syndrome = candidates[bank].syndrome[lane];
        for (int index = 0; index < 2; index++) begin
          arriving[bank][lane].flip[index].valid = candidates[bank].flip_valid[lane][index];
          arriving[bank][lane].flip[index].row_part = candidates[bank].position[lane][index][ROW_W];
          arriving[bank][lane].flip[index].offset =
              candidates[bank].position[lane][index][ROW_W-1:0];
        end
        arriving_decoded[bank][lane] = candidates[bank].decoded[lane] && candidate_reads[bank];
      end
    end
  end

  decode_array_t checking;  // read at t, during slot t+9
  decode_array_t budgeting;  // during slot t+10
  decode_array_t selecting;  // during slot t+11

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          checking[bank][lane].valid  <= 1'b0;
          budgeting[bank][lane].valid <= 1'b0;
          selecting[bank][lane].valid <= 1'b0;
        end
      end
    end else if (issue.advance) begin
      checking  <= arriving;
      budgeting <= checking;
      selecting <= budgeting;
    end
  end

  // FLIP LANES
  // Flip positions to lanes of one tile. Bank b meets the row part of bank b-1
  // or b and the column part of bank b+1 or b+2, and its neighbour above in
  // the same slot.
  typedef logic [ENGINE_LANES-1:0][ENGINE_LANES-1:0] bank_matrix_t;
  typedef logic [ENGINE_LANES*ENGINE_LANES-1:0] flat_matrix_t;

  flat_matrix_t [BANKS-1:0] far_row_lanes;  // select stage on the check tile
  flat_matrix_t [BANKS-1:1] far_column_lanes;
  flat_matrix_t [BANKS-1:0] near_row_lanes;  // select stage on the budget tile
  flat_matrix_t [BANKS-1:1] near_column_lanes;
  bank_matrix_t [BANKS-2:0] budget_row_lanes;  // budget stage on its own tile
  bank_matrix_t [BANKS-1:1] budget_column_lanes;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_decode_bank
    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_decode_lane
      logic [1:0] budget_flip_valid;
      logic [1:0] budget_row_part;
      row_t [1:0] budget_offset;
      logic [1:0] select_valid;
      logic [1:0] select_row_part;
      row_t [1:0] select_offset;
      logic [ENGINE_LANES-1:0] far_row;
      logic [ENGINE_LANES-1:0] near_row;

      for (genvar index = 0; index < 2; index++) begin : g_flip
        assign budget_flip_valid[index] = budgeting[bank][lane].flip[index].valid;
        assign budget_row_part[index] = budgeting[bank][lane].flip[index].row_part;
        assign budget_offset[index] = budgeting[bank][lane].flip[index].offset;
        assign select_valid[index] = selecting[bank][lane].flip[index].valid;
        assign select_row_part[index] = selecting[bank][lane].flip[index].row_part;
        assign select_offset[index] = selecting[bank][lane].flip[index].offset;
      end

      cfec_arbiter_flip_decode #(
          .ROW_PART(1'b1)
      ) u_far_row (
          .flip_valid   (select_valid),
          .flip_row_part(select_row_part),
          .flip_offset  (select_offset),
          .tile         (check_context.tile),
          .lanes        (far_row)
      );

      cfec_arbiter_flip_decode #(
          .ROW_PART(1'b1)
      ) u_near_row (
          .flip_valid   (select_valid),
          .flip_row_part(select_row_part),
          .flip_offset  (select_offset),
          .tile         (budget_tile),
          .lanes        (near_row)
      );

      assign far_row_lanes[bank][lane*ENGINE_LANES+:ENGINE_LANES]  = far_row;
      assign near_row_lanes[bank][lane*ENGINE_LANES+:ENGINE_LANES] = near_row;

      if (bank < BANKS - 1) begin : g_budget_row
        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b1)
        ) u_decode (
            .flip_valid   (budget_flip_valid),
            .flip_row_part(budget_row_part),
            .flip_offset  (budget_offset),
            .tile         (budget_tile),
            .lanes        (budget_row_lanes[bank][lane])
        );
      end

      if (bank > 0) begin : g_column
        logic [ENGINE_LANES-1:0] far_column;
        logic [ENGINE_LANES-1:0] near_column;

        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b0)
        ) u_budget (
            .flip_valid   (budget_flip_valid),
            .flip_row_part(budget_row_part),
            .flip_offset  (budget_offset),
            .tile         (budget_tile),
            .lanes        (budget_column_lanes[bank][lane])
        );

        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b0)
        ) u_far (
            .flip_valid   (select_valid),
            .flip_row_part(select_row_part),
            .flip_offset  (select_offset),
            .tile         (check_context.tile),
            .lanes        (far_column)
        );

        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b0)
        ) u_near (
            .flip_valid   (select_valid),
            .flip_row_part(select_row_part),
            .flip_offset  (select_offset),
            .tile         (budget_tile),
            .lanes        (near_column)
        );

        assign far_column_lanes[bank][lane*ENGINE_LANES+:ENGINE_LANES]  = far_column;
        assign near_column_lanes[bank][lane*ENGINE_LANES+:ENGINE_LANES] = near_column;
      end
    end
  end

  // Lanes of each bank whose entries the updates of the source lanes hit
  function automatic lane_mask_t stale_lanes(
      input lane_mask_t row_sources, input lane_mask_t column_sources,
      input flat_matrix_t [BANKS-1:0] row_hits, input flat_matrix_t [BANKS-1:0] column_hits);
    lane_mask_t stale;
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_matrix_t row_lanes;
      bank_matrix_t column_lanes;
      row_lanes = row_hits[bank];
      column_lanes = column_hits[bank];
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        stale[bank][lane] = 1'b0;
        for (int source = 0; source < ENGINE_LANES; source++) begin
          stale[bank][lane] |= row_sources[bank][source] && row_lanes[source][lane]
              || column_sources[bank][source] && column_lanes[source][lane];
        end
      end
    end
    return stale;
  endfunction

  // CHECK STAGE
  // Updates that landed up to the end of slot t+8 come from the touched flags.
  // The select stage holds the read of slot t-2, whose commit lands at the end
  // of slot t+9, so its hits on this tile are worked out here.
  lane_mask_t early_stale;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] row_needs;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] column_needs;
  flat_matrix_t [BANKS-1:0] far_row_hits;  // [bank][source lane][lane]
  flat_matrix_t [BANKS-1:0] far_column_hits;

  assign commit.lookup_parity = check_context.slot_index[3];
  assign commit.lookup_tile   = check_context.tile;
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      commit.lookup_store[bank] = store_t'(int'(check_context.base) + bank);
    end
  end

  assign early_stale = commit.lookup_touched;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        row_needs[bank][lane] = part_need(checking[bank][lane].flip, 1'b1);
        column_needs[bank][lane] = part_need(checking[bank][lane].flip, 1'b0);
      end
    end
  end

  cfec_arbiter_stale_route #(
      .WIDTH(ENGINE_LANES * ENGINE_LANES)
  ) u_far_hits (
      .after_shift   (check_far_shift),
      .row_updates   (far_row_lanes),
      .column_updates(far_column_lanes),
      .row_stale     (far_row_hits),
      .column_stale  (far_column_hits)
  );

  lane_mask_t budget_early_stale;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] budget_row_needs;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] budget_column_needs;
  flat_matrix_t [BANKS-1:0] budget_far_row_hits;
  flat_matrix_t [BANKS-1:0] budget_far_column_hits;

  always_ff @(posedge clk) begin
    if (issue.advance) begin
      budget_early_stale <= early_stale;
      budget_row_needs <= row_needs;
      budget_column_needs <= column_needs;
      budget_far_row_hits <= far_row_hits;
      budget_far_column_hits <= far_column_hits;
    end
  end

  // BUDGET STAGE
  // Every input of the scan comes from a flop. The late stale drops come after
  // it in the select stage, so that no path from the registered grants runs
  // through a scan.
  lane_mask_t eligible;
  lane_mask_t admitted;  // after rules 1 and 2
  budget_t [BANKS-1:0][ENGINE_LANES-1:0] budget_before;

  lane_mask_t budget_valid;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        budget_valid[bank][lane] = budgeting[bank][lane].valid;
      end
    end
  end

  assign eligible = budget_valid & ~budget_early_stale;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_budget
    count_t [ENGINE_LANES-1:0] row_before;
    count_t [ENGINE_LANES-1:0] column_before;

    cfec_arbiter_budget u_budget (
        .eligible     (eligible[bank]),
        .row_needs    (budget_row_needs[bank]),
        .column_needs (budget_column_needs[bank]),
        .admitted     (admitted[bank]),
        .row_before   (row_before),
        .column_before(column_before)
    );

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      assign budget_before[bank][lane] = '{row: row_before[lane], column: column_before[lane]};
    end
  end

  // Updates landing at the end of slot t+9, from the grants of slot t-2
  lane_mask_t committed;  // grants of the select stage one slot earlier
  lane_mask_t far_row_sources;
  lane_mask_t far_column_sources;
  lane_mask_t far_stale;

  cfec_arbiter_stale_route #(
      .WIDTH(ENGINE_LANES)
  ) u_far_sources (
      .after_shift   (budget_far_shift),
      .row_updates   (committed),
      .column_updates(committed[BANKS-1:1]),
      .row_stale     (far_row_sources),
      .column_stale  (far_column_sources)
  );

  assign far_stale = stale_lanes(
      far_row_sources, far_column_sources, budget_far_row_hits, budget_far_column_hits
  );

  // The read of slot t-1 is in the select stage, and its commit lands at the
  // end of slot t+10
  flat_matrix_t [BANKS-1:0] near_row_hits;
  flat_matrix_t [BANKS-1:0] near_column_hits;

  cfec_arbiter_stale_route #(
      .WIDTH(ENGINE_LANES * ENGINE_LANES)
  ) u_near_hits (
      .after_shift   (budget_near_shift),
      .row_updates   (near_row_lanes),
      .column_updates(near_column_lanes),
      .row_stale     (near_row_hits),
      .column_stale  (near_column_hits)
  );

  // Same-slot pairs: bank b and b+1 share only the diagonal tile of W(b+1)
  pair_matrix_t same_slot_conflicts;  // [bank b][lane of b][lane of b+1]

  always_comb begin
    for (int bank = 0; bank < BANKS - 1; bank++) begin
      for (int lower = 0; lower < ENGINE_LANES; lower++) begin
        for (int upper = 0; upper < ENGINE_LANES; upper++) begin
          same_slot_conflicts[bank][lower][upper] = budget_row_lanes[bank][lower][upper]
              || budget_column_lanes[bank+1][upper][lower];
        end
      end
    end
  end

  lane_mask_t select_admitted;
  lane_mask_t select_far_stale;
  flat_matrix_t [BANKS-1:0] select_row_hits;
  flat_matrix_t [BANKS-1:0] select_column_hits;
  pair_matrix_t select_conflicts;
  budget_t [BANKS-1:0][ENGINE_LANES-1:0] select_budget_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_admitted <= '0;
    end else if (issue.advance) begin
      select_admitted <= admitted;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.advance) begin
      select_far_stale <= far_stale;
      select_row_hits <= near_row_hits;
      select_column_hits <= near_column_hits;
      select_conflicts <= same_slot_conflicts;
      select_budget_before <= budget_before;
    end
  end

  // SELECT STAGE
  lane_mask_t near_row_sources;
  lane_mask_t near_column_sources;
  lane_mask_t near_stale;
  lane_mask_t late_stale;
  lane_mask_t left;  // after rules 1 to 3
  lane_mask_t granted;  // after rule 4

  cfec_arbiter_stale_route #(
      .WIDTH(ENGINE_LANES)
  ) u_near_sources (
      .after_shift   (select_near_shift),
      .row_updates   (committed),
      .column_updates(committed[BANKS-1:1]),
      .row_stale     (near_row_sources),
      .column_stale  (near_column_sources)
  );

  assign near_stale = stale_lanes(
      near_row_sources, near_column_sources, select_row_hits, select_column_hits
  );
  assign late_stale = select_far_stale | near_stale;

  assign left = select_admitted & ~late_stale;

  // Same-slot rule against the decodes of the bank below left by rules 1 to 3
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_grant_bank
    for (genvar upper = 0; upper < ENGINE_LANES; upper++) begin : g_grant_lane
      if (bank == 0) begin : g_bottom
        assign granted[bank][upper] = left[bank][upper];
      end else begin : g_above
        logic [ENGINE_LANES-1:0] conflicts;

        for (genvar lower = 0; lower < ENGINE_LANES; lower++) begin : g_lower
          assign conflicts[lower] = select_conflicts[bank-1][lower][upper];
        end

        assign granted[bank][upper] = left[bank][upper] && !(|(left[bank-1] & conflicts));
      end
    end
  end

  // COMMIT PORTS
  // Flips and crossing updates are decoded to ports in the select stage, so
  // that the window and the store take them from registers. Ports follow the
  // admitted lanes, and only the valid bits wait for the same-slot rule.
  logic  [FLIP_PORTS-1:0] port_valid;
  row_t  [FLIP_PORTS-1:0] port_row;
  row_t  [FLIP_PORTS-1:0] port_column;
  logic  [FLIP_PORTS-1:0] cross_valid;
  row_t  [FLIP_PORTS-1:0] cross_entry;
  synd_t [FLIP_PORTS-1:0] cross_syndrome;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_port_bank
    logic [ENGINE_LANES-1:0][1:0] flip_valid;
    logic [ENGINE_LANES-1:0][1:0] flip_row_part;
    row_t [ENGINE_LANES-1:0][1:0] flip_offset;

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      for (genvar index = 0; index < 2; index++) begin : g_flip
        assign flip_valid[lane][index] = selecting[bank][lane].flip[index].valid;
        assign flip_row_part[lane][index] = selecting[bank][lane].flip[index].row_part;
        assign flip_offset[lane][index] = selecting[bank][lane].flip[index].offset;
      end
    end

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int FIRST = flip_port(bank, part, 0);
      localparam logic ROW_PART = part == FLIP_ROW_PART;

      count_t [ENGINE_LANES-1:0] first_port;

      for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_first_port
        assign first_port[lane] = ROW_PART ? select_budget_before[bank][lane].row
            : select_budget_before[bank][lane].column;
      end

      cfec_arbiter_commit_ports #(
          .BANK(bank),
          .PART(part)
      ) u_ports (
          .admitted      (select_admitted[bank]),
          .applying      (granted[bank]),
          .flip_valid    (flip_valid),
          .flip_row_part (flip_row_part),
          .flip_offset   (flip_offset),
          .first_port    (first_port),
          .tile          (select_context.tile),
          .port_valid    (port_valid[FIRST+:COMMIT_BUDGET]),
          .port_row      (port_row[FIRST+:COMMIT_BUDGET]),
          .port_column   (port_column[FIRST+:COMMIT_BUDGET]),
          .cross_valid   (cross_valid[FIRST+:COMMIT_BUDGET]),
          .cross_entry   (cross_entry[FIRST+:COMMIT_BUDGET]),
          .cross_syndrome(cross_syndrome[FIRST+:COMMIT_BUDGET])
      );
    end
  end

  // FLIPS BY SLOT
  // A window slot is the newer block of at most one bank and the older block
  // of at most one bank, so each of its flip inputs takes one port of one bank.
  logic [SLOTS-1:0][BANKS-1:0] newer_banks;
  logic [SLOTS-1:0][BANKS-1:0] older_banks;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_row;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_column;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_row;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_column;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        newer_banks[slot][bank] = slot_t'(int'(select_context.base) + bank) == slot_t'(slot);
        older_banks[slot][bank] =
            slot_t'(int'(select_context.base) + bank + SLOTS - 1) == slot_t'(slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        row_flip_valid[slot][index] = 1'b0;
        row_flip_row[slot][index] = '0;
        row_flip_column[slot][index] = '0;
        column_flip_valid[slot][index] = 1'b0;
        column_flip_row[slot][index] = '0;
        column_flip_column[slot][index] = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          int row_port;
          int column_port;
          row_port = flip_port(bank, FLIP_ROW_PART, index);
          column_port = flip_port(bank, FLIP_COLUMN_PART, index);
          if (newer_banks[slot][bank]) begin
            row_flip_valid[slot][index] |= port_valid[row_port];
            row_flip_row[slot][index] |= port_row[row_port];
            row_flip_column[slot][index] |= port_column[row_port];
          end
          if (older_banks[slot][bank]) begin
            column_flip_valid[slot][index] |= port_valid[column_port];
            column_flip_row[slot][index] |= port_row[column_port];
            column_flip_column[slot][index] |= port_column[column_port];
          end
        end
      end
    end
  end

  // COMMIT REGISTER
  // The commit of slot t+11 is applied in the clock of the next issue slot,
  // never in an idle clock, so that the touched flags and zero flags count
  // slots alone. Store reads and touched lookups in that clock include it.
  store_t commit_base;
  logic [2:0] commit_tile;
  decode_array_t commit_decodes;
  logic [FLIP_PORTS-1:0] pending_flips;
  logic [FLIP_PORTS-1:0] pending_crosses;
  row_t [FLIP_PORTS-1:0] pending_rows;
  row_t [FLIP_PORTS-1:0] pending_columns;
  row_t [FLIP_PORTS-1:0] pending_entries;
  synd_t [FLIP_PORTS-1:0] pending_syndromes;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_row_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_row_rows;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_row_columns;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_column_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_column_rows;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_column_columns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
      pending_flips <= '0;
      pending_crosses <= '0;
      slot_row_valid <= '0;
      slot_column_valid <= '0;
    end else if (issue.advance) begin
      committed <= granted;
      pending_flips <= port_valid;
      pending_crosses <= cross_valid;
      slot_row_valid <= row_flip_valid;
      slot_column_valid <= column_flip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.advance) begin
      commit_base <= select_context.base;
      commit_tile <= select_context.tile;
      commit_decodes <= selecting;
      pending_rows <= port_row;
      pending_columns <= port_column;
      pending_entries <= cross_entry;
      pending_syndromes <= cross_syndrome;
      slot_row_rows <= row_flip_row;
      slot_row_columns <= row_flip_column;
      slot_column_rows <= column_flip_row;
      slot_column_columns <= column_flip_column;
    end
  end

  // ISSUED PORTS
  // The issue slot gates only the valid bits of the ports, so that the advance
  // input stays off the flip count. The window gates the flips by slot itself.
  assign flips.valid = issue.advance ? pending_flips : '0;
  assign flips.row = pending_rows;
  assign flips.column = pending_columns;
  assign flips.row_flip_valid = slot_row_valid;
  assign flips.row_flip_row = slot_row_rows;
  assign flips.row_flip_column = slot_row_columns;
  assign flips.column_flip_valid = slot_column_valid;
  assign flips.column_flip_row = slot_column_rows;
  assign flips.column_flip_column = slot_column_columns;
  assign flips.tile = commit_tile;
  assign commit.cross_valid = issue.advance ? pending_crosses : '0;
  assign commit.cross_entry = pending_entries;
  assign commit.cross_syndrome = pending_syndromes;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_store_bank
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int FIRST = flip_port(bank, part, 0);
      localparam logic ROW_PART = part == FLIP_ROW_PART;

      store_t cross_store;
      slot_t  flip_slot;

      assign cross_store = ROW_PART ? store_t'(int'(commit_base) + bank + 1)
          : store_t'(int'(commit_base) + bank + STORES - 1);
      assign flip_slot = ROW_PART ? slot_t'(int'(commit_base) + bank)
          : slot_t'(int'(commit_base) + bank + SLOTS - 1);

      for (genvar index = 0; index < COMMIT_BUDGET; index++) begin : g_port
        assign commit.cross_store[FIRST+index] = cross_store;
        assign flips.slot[FIRST+index] = flip_slot;
      end
    end
  end

  logic [ENGINE_LANES-1:0] w0_lanes;  // bank 0 lanes with a column-part flip

  always_comb begin
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      w0_lanes[lane] = part_need(commit_decodes[0][lane].flip, 1'b0) != '0;
    end
  end

  assign commit.own_tile  = commit_tile;
  assign commit.own_valid = issue.advance ? committed : '0;
  assign commit.w0_slot   = slot_t'(int'(commit_base) + SLOTS - 1);
  assign commit.w0_flip   = issue.advance && |(committed[0] & w0_lanes);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      commit.own_store[bank] = store_t'(int'(commit_base) + bank);
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        commit.own_syndrome[bank][lane] = commit_decodes[bank][lane].syndrome;
      end
    end
  end

  // ACTIVITY
  logic [$clog2(ENGINES+1)-1:0] arriving_count;
  logic [$clog2(FLIP_PORTS+1)-1:0] flip_count;

  cfec_arbiter_popcount #(
      .COUNT(ENGINES)
  ) u_decode_count (
      .bits (arriving_decoded),
      .total(arriving_count)
  );

  cfec_arbiter_popcount #(
      .COUNT(FLIP_PORTS)
  ) u_flip_count (
      .bits (pending_flips),
      .total(flip_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_decodes <= '0;
      flip_writes <= '0;
    end else begin
      engine_decodes <= issue.advance ? arriving_count : '0;
      flip_writes <= issue.advance ? flip_count : '0;
    end
  end

endmodule
