// Commit arbiter: stale drop, flip budget and same-slot rule, then the commit ports.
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
  typedef logic [BANKS-1:0][ENGINE_LANES-1:0][ENGINE_LANES-1:0] lane_matrix_t;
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
  localparam int READ_STAGES = CONTEXT_STAGES - 2;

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
  // Only the cover module reads the slot index of the select stage
  /* verilator lint_off UNUSEDSIGNAL */
  context_t select_context;
  /* verilator lint_on UNUSEDSIGNAL */

  assign candidate_reads = reads[READ_STAGES-1];
  assign check_context   = contexts[CONTEXT_STAGES-2];
  assign select_context  = contexts[CONTEXT_STAGES-1];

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
  decode_array_t selecting;  // read at t, during slot t+10

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          checking[bank][lane].valid <= 1'b0;
        end
      end
    end else if (issue.advance) begin
      checking <= arriving;
    end
  end

  // CHECK STAGE
  // Updates that landed up to the end of slot t+8 come from the touched flags.
  // The commit of the read one slot earlier lands at the end of slot t+9, so
  // its hits are worked out here from its flips and applied once its final
  // drops are known. Across a shift every pair moves down one bank.
  lane_mask_t early_stale;
  lane_matrix_t row_hits;  // [bank][source lane][lane]
  lane_matrix_t column_hits;
  pair_matrix_t same_slot_conflicts;  // [bank b][lane of b][lane of b+1]
  logic check_after_shift;

  assign check_after_shift = check_context.slot_index == '0;

  assign commit.lookup_parity = check_context.slot_index[3];
  assign commit.lookup_tile = check_context.tile;
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      commit.lookup_store[bank] = store_t'(int'(check_context.base) + bank);
    end
  end

  assign early_stale = commit.lookup_touched;

  // Flip positions to lanes of the checked tile. Bank b meets the row part
  // of bank b-1 or b and the column part of bank b+1 or b+2, and its
  // neighbour above in the same slot.
  typedef logic [ENGINE_LANES-1:0][ENGINE_LANES-1:0] bank_matrix_t;

  bank_matrix_t [BANKS-2:0] checking_row_lanes;  // [bank][lane][lane hit]
  bank_matrix_t [BANKS-1:1] checking_column_lanes;
  bank_matrix_t [BANKS-1:0] selecting_row_lanes;
  bank_matrix_t [BANKS-1:1] selecting_column_lanes;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_decode_bank
    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_decode_lane
      logic [1:0] checking_valid;
      logic [1:0] checking_row_part;
      row_t [1:0] checking_offset;
      logic [1:0] selecting_valid;
      logic [1:0] selecting_row_part;
      row_t [1:0] selecting_offset;

      for (genvar index = 0; index < 2; index++) begin : g_flip
        assign checking_valid[index] = checking[bank][lane].flip[index].valid;
        assign checking_row_part[index] = checking[bank][lane].flip[index].row_part;
        assign checking_offset[index] = checking[bank][lane].flip[index].offset;
        assign selecting_valid[index] = selecting[bank][lane].flip[index].valid;
        assign selecting_row_part[index] = selecting[bank][lane].flip[index].row_part;
        assign selecting_offset[index] = selecting[bank][lane].flip[index].offset;
      end

      if (bank < BANKS - 1) begin : g_checking_row
        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b1)
        ) u_decode (
            .flip_valid   (checking_valid),
            .flip_row_part(checking_row_part),
            .flip_offset  (checking_offset),
            .tile         (check_context.tile),
            .lanes        (checking_row_lanes[bank][lane])
        );
      end

      if (bank > 0) begin : g_checking_column
        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b0)
        ) u_decode (
            .flip_valid   (checking_valid),
            .flip_row_part(checking_row_part),
            .flip_offset  (checking_offset),
            .tile         (check_context.tile),
            .lanes        (checking_column_lanes[bank][lane])
        );

        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b0)
        ) u_selecting_column (
            .flip_valid   (selecting_valid),
            .flip_row_part(selecting_row_part),
            .flip_offset  (selecting_offset),
            .tile         (check_context.tile),
            .lanes        (selecting_column_lanes[bank][lane])
        );
      end

      cfec_arbiter_flip_decode #(
          .ROW_PART(1'b1)
      ) u_selecting_row (
          .flip_valid   (selecting_valid),
          .flip_row_part(selecting_row_part),
          .flip_offset  (selecting_offset),
          .tile         (check_context.tile),
          .lanes        (selecting_row_lanes[bank][lane])
      );
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hits
    if (bank == 0) begin : g_row_first
      assign row_hits[bank] = check_after_shift ? selecting_row_lanes[bank] : '0;
    end else begin : g_row
      assign row_hits[bank] = check_after_shift ? selecting_row_lanes[bank]
          : selecting_row_lanes[bank-1];
    end

    if (bank + 2 < BANKS) begin : g_column
      assign column_hits[bank] = check_after_shift ? selecting_column_lanes[bank+2]
          : selecting_column_lanes[bank+1];
    end else if (bank + 1 < BANKS) begin : g_column_next
      assign column_hits[bank] = check_after_shift ? '0 : selecting_column_lanes[bank+1];
    end else begin : g_column_last
      assign column_hits[bank] = '0;
    end
  end

  // Bank b and b+1 share only the diagonal tile of W(b+1)
  always_comb begin
    for (int bank = 0; bank < BANKS - 1; bank++) begin
      for (int lower = 0; lower < ENGINE_LANES; lower++) begin
        for (int upper = 0; upper < ENGINE_LANES; upper++) begin
          same_slot_conflicts[bank][lower][upper] = checking_row_lanes[bank][lower][upper]
              || checking_column_lanes[bank+1][upper][lower];
        end
      end
    end
  end

  lane_mask_t   select_early_stale;
  lane_matrix_t select_row_hits;
  lane_matrix_t select_column_hits;
  pair_matrix_t select_conflicts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          selecting[bank][lane].valid <= 1'b0;
        end
      end
    end else if (issue.advance) begin
      selecting <= checking;
      select_early_stale <= early_stale;
      select_row_hits <= row_hits;
      select_column_hits <= column_hits;
      select_conflicts <= same_slot_conflicts;
    end
  end

  // SELECT STAGE
  count_t [BANKS-1:0][ENGINE_LANES-1:0] row_needs;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] column_needs;
  lane_mask_t committed;  // decodes of the commit register, read one slot earlier
  lane_mask_t row_committed;  // committed decodes of the bank that the row hits came from
  lane_mask_t column_committed;
  lane_mask_t late_stale;
  lane_mask_t eligible;
  lane_mask_t admitted;  // after rules 1 and 2
  lane_mask_t granted;  // after rule 3
  budget_t [BANKS-1:0][ENGINE_LANES-1:0] budget_before;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_select_bank
    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_select_lane
      logic [ENGINE_LANES-1:0] row_sources;  // source lanes whose commit hits this lane
      logic [ENGINE_LANES-1:0] column_sources;

      for (genvar source_lane = 0; source_lane < ENGINE_LANES; source_lane++) begin : g_source
        assign row_sources[source_lane] = select_row_hits[bank][source_lane][lane];
        assign column_sources[source_lane] = select_column_hits[bank][source_lane][lane];
      end

      assign late_stale[bank][lane] = |(row_committed[bank] & row_sources)
          || |(column_committed[bank] & column_sources);
      assign row_needs[bank][lane] = part_need(selecting[bank][lane].flip, 1'b1);
      assign column_needs[bank][lane] = part_need(selecting[bank][lane].flip, 1'b0);
      assign eligible[bank][lane] = selecting[bank][lane].valid
          && !select_early_stale[bank][lane] && !late_stale[bank][lane];
    end
  end

  // Budget in lane order
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_budget
    count_t [ENGINE_LANES-1:0] row_before;
    count_t [ENGINE_LANES-1:0] column_before;

    cfec_arbiter_budget u_budget (
        .eligible     (eligible[bank]),
        .row_needs    (row_needs[bank]),
        .column_needs (column_needs[bank]),
        .admitted     (admitted[bank]),
        .row_before   (row_before),
        .column_before(column_before)
    );

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      assign budget_before[bank][lane] = '{row: row_before[lane], column: column_before[lane]};
    end
  end

  // Same-slot rule against the admitted decodes of the bank below
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_grant_bank
    for (genvar upper = 0; upper < ENGINE_LANES; upper++) begin : g_grant_lane
      if (bank == 0) begin : g_bottom
        assign granted[bank][upper] = admitted[bank][upper];
      end else begin : g_above
        logic [ENGINE_LANES-1:0] conflicts;

        for (genvar lower = 0; lower < ENGINE_LANES; lower++) begin : g_lower
          assign conflicts[lower] = select_conflicts[bank-1][lower][upper];
        end

        assign granted[bank][upper] = admitted[bank][upper] && !(|(admitted[bank-1] & conflicts));
      end
    end
  end

  // COMMIT REGISTER
  // The commit of slot t+10 is registered here and applied in the next clock,
  // so it lands before any later read. Store reads and zero flags include the
  // commit being applied.
  logic pending;
  store_t commit_base;
  logic [2:0] commit_tile;
  decode_array_t commit_decodes;
  budget_t [BANKS-1:0][ENGINE_LANES-1:0] commit_budget_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending   <= 1'b0;
      committed <= '0;
    end else begin
      pending <= issue.advance;
      if (issue.advance) begin
        committed <= granted;
      end
    end
  end

  // Late stale sources
  // The grants are routed to the banks that they make stale before they are
  // registered, with the shift of the check stage, which becomes the select
  // stage at the same advance. The stale check then starts from a flop, ahead
  // of the budget scan.
  lane_mask_t row_granted;
  lane_mask_t column_granted;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_sources
    if (bank == 0) begin : g_row_first
      assign row_granted[bank] = check_after_shift ? granted[bank] : '0;
    end else begin : g_row
      assign row_granted[bank] = check_after_shift ? granted[bank] : granted[bank-1];
    end

    if (bank + 2 < BANKS) begin : g_column
      assign column_granted[bank] = check_after_shift ? granted[bank+2] : granted[bank+1];
    end else if (bank + 1 < BANKS) begin : g_column_next
      assign column_granted[bank] = check_after_shift ? '0 : granted[bank+1];
    end else begin : g_column_last
      assign column_granted[bank] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_committed <= '0;
      column_committed <= '0;
    end else if (issue.advance) begin
      row_committed <= row_granted;
      column_committed <= column_granted;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.advance) begin
      commit_base <= select_context.base;
      commit_tile <= select_context.tile;
      commit_decodes <= selecting;
      commit_budget_before <= budget_before;
    end
  end

  // COMMIT PORTS
  lane_mask_t applying;

  assign applying = pending ? committed : '0;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_port_bank
    logic [ENGINE_LANES-1:0][1:0] flip_valid;
    logic [ENGINE_LANES-1:0][1:0] flip_row_part;
    row_t [ENGINE_LANES-1:0][1:0] flip_offset;

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      for (genvar index = 0; index < 2; index++) begin : g_flip
        assign flip_valid[lane][index] = commit_decodes[bank][lane].flip[index].valid;
        assign flip_row_part[lane][index] = commit_decodes[bank][lane].flip[index].row_part;
        assign flip_offset[lane][index] = commit_decodes[bank][lane].flip[index].offset;
      end
    end

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int FIRST = flip_port(bank, part, 0);
      localparam logic ROW_PART = part == FLIP_ROW_PART;

      count_t [ENGINE_LANES-1:0] first_port;
      store_t cross_store;
      slot_t flip_slot;

      for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_first_port
        assign first_port[lane] = ROW_PART ? commit_budget_before[bank][lane].row
            : commit_budget_before[bank][lane].column;
      end

      cfec_arbiter_commit_ports #(
          .BANK(bank),
          .PART(part)
      ) u_ports (
          .applying      (applying[bank]),
          .flip_valid    (flip_valid),
          .flip_row_part (flip_row_part),
          .flip_offset   (flip_offset),
          .first_port    (first_port),
          .tile          (commit_tile),
          .port_valid    (flips.valid[FIRST+:COMMIT_BUDGET]),
          .port_row      (flips.row[FIRST+:COMMIT_BUDGET]),
          .port_column   (flips.column[FIRST+:COMMIT_BUDGET]),
          .cross_valid   (commit.cross_valid[FIRST+:COMMIT_BUDGET]),
          .cross_entry   (commit.cross_entry[FIRST+:COMMIT_BUDGET]),
          .cross_syndrome(commit.cross_syndrome[FIRST+:COMMIT_BUDGET])
      );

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
  assign commit.own_valid = applying;
  assign commit.w0_slot   = slot_t'(int'(commit_base) + SLOTS - 1);
  assign commit.w0_flip   = |(applying[0] & w0_lanes);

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
      .bits (flips.valid),
      .total(flip_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_decodes <= '0;
      flip_writes <= '0;
    end else begin
      engine_decodes <= issue.advance ? arriving_count : '0;
      flip_writes <= flip_count;
    end
  end

endmodule
