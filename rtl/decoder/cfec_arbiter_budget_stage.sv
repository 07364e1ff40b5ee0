// Budget stage of the commit arbiter: flip budget scan, late stale drops and same-slot pairs.
module cfec_arbiter_budget_stage
  import cfec_pkg::*;
#(
    localparam int COUNT_W  = $clog2(COMMIT_BUDGET + 1),
    localparam int MATRIX_W = ENGINE_LANES * ENGINE_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Budget stage registers
    input arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0]              budgeting,
    input logic            [      2:0]                                budget_tile,
    input logic            [      3:0]                                budget_slot_index,
    input logic            [BANKS-1:0][ENGINE_LANES-1:0]              budget_early_stale,
    input logic            [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] budget_row_needs,
    input logic            [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] budget_column_needs,
    input logic            [BANKS-1:0][    MATRIX_W-1:0]              budget_far_row_hits,
    input logic            [BANKS-1:0][    MATRIX_W-1:0]              budget_far_column_hits,

    // Grants of the select stage one slot earlier
    input logic [BANKS-1:0][ENGINE_LANES-1:0] committed,

    // Select stage registers
    output arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0]                   selecting,
    output arbiter_flip_t   [BANKS-1:0][ENGINE_LANES-1:0][             1:0] select_flips,
    output logic            [BANKS-1:0][ENGINE_LANES-1:0]                   select_admitted,
    output logic            [BANKS-1:0][ENGINE_LANES-1:0]                   select_far_stale,
    output logic            [BANKS-1:0][    MATRIX_W-1:0]                   select_row_hits,
    output logic            [BANKS-1:0][    MATRIX_W-1:0]                   select_column_hits,
    output logic            [BANKS-2:0][ENGINE_LANES-1:0][ENGINE_LANES-1:0] select_conflicts,
    output logic            [BANKS-1:0][ENGINE_LANES-1:0][     COUNT_W-1:0] select_row_before,
    output logic            [BANKS-1:0][ENGINE_LANES-1:0][     COUNT_W-1:0] select_column_before
);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ENGINE_LANES-1:0][ENGINE_LANES-1:0] bank_matrix_t;
  typedef logic [MATRIX_W-1:0] flat_matrix_t;
  typedef logic [BANKS-1:0][ENGINE_LANES-1:0] lane_mask_t;
  typedef logic [BANKS-2:0][ENGINE_LANES-1:0][ENGINE_LANES-1:0] pair_matrix_t;

  // A shift lies between reads one or two slots apart
  logic budget_far_shift;
  logic budget_near_shift;  // budget stage and select stage

  assign budget_far_shift  = budget_slot_index < 4'd2;
  assign budget_near_shift = budget_slot_index == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          selecting[bank][lane].valid <= 1'b0;
        end
      end
    end else if (advance) begin
      selecting <= budgeting;
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        select_flips[bank][lane] = selecting[bank][lane].flip;
      end
    end
  end

  // FLIP LANES
  // Flip positions to lanes of the budget tile. Bank b meets the row part of
  // bank b-1 or b and the column part of bank b+1 or b+2, and its neighbour
  // above in the same slot.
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
      ) u_near_row (
          .flip_valid   (select_valid),
          .flip_row_part(select_row_part),
          .flip_offset  (select_offset),
          .tile         (budget_tile),
          .lanes        (near_row)
      );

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
        ) u_near (
            .flip_valid   (select_valid),
            .flip_row_part(select_row_part),
            .flip_offset  (select_offset),
            .tile         (budget_tile),
            .lanes        (near_column)
        );

        assign near_column_lanes[bank][lane*ENGINE_LANES+:ENGINE_LANES] = near_column;
      end
    end
  end

  // BUDGET SCAN
  // Every input of the scan comes from a flop. The late stale drops come after
  // it in the select stage, so that no path from the registered grants runs
  // through a scan.
  lane_mask_t budget_valid;
  lane_mask_t eligible;
  lane_mask_t admitted;  // after rules 1 and 2
  count_t [BANKS-1:0][ENGINE_LANES-1:0] row_before;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] column_before;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        budget_valid[bank][lane] = budgeting[bank][lane].valid;
      end
    end
  end

  assign eligible = budget_valid & ~budget_early_stale;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_budget
    cfec_arbiter_budget u_budget (
        .eligible     (eligible[bank]),
        .row_needs    (budget_row_needs[bank]),
        .column_needs (budget_column_needs[bank]),
        .admitted     (admitted[bank]),
        .row_before   (row_before[bank]),
        .column_before(column_before[bank])
    );
  end

  // LATE STALE DROPS
  // Updates landing at the end of slot t+9, from the grants of slot t-2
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

  cfec_arbiter_stale_lanes u_far_stale (
      .row_sources   (far_row_sources),
      .column_sources(far_column_sources),
      .row_hits      (budget_far_row_hits),
      .column_hits   (budget_far_column_hits),
      .stale         (far_stale)
  );

  // The read of slot t-1 is in the select stage, and its commit lands at the
  // end of slot t+10
  flat_matrix_t [BANKS-1:0] near_row_hits;
  flat_matrix_t [BANKS-1:0] near_column_hits;

  cfec_arbiter_stale_route #(
      .WIDTH(MATRIX_W)
  ) u_near_hits (
      .after_shift   (budget_near_shift),
      .row_updates   (near_row_lanes),
      .column_updates(near_column_lanes),
      .row_stale     (near_row_hits),
      .column_stale  (near_column_hits)
  );

  // SAME-SLOT PAIRS
  // Bank b and b+1 share only the diagonal tile of W(b+1)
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

  // SELECT STAGE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_admitted <= '0;
    end else if (advance) begin
      select_admitted <= admitted;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      select_far_stale <= far_stale;
      select_row_hits <= near_row_hits;
      select_column_hits <= near_column_hits;
      select_conflicts <= same_slot_conflicts;
      select_row_before <= row_before;
      select_column_before <= column_before;
    end
  end

endmodule
