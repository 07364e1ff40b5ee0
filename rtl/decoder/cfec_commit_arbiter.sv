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

  localparam int COUNT_W = $clog2(COMMIT_BUDGET + 1);
  localparam int MATRIX_W = ENGINE_LANES * ENGINE_LANES;

  // STAGE REGISTERS
  logic [2:0] budget_tile;
  logic [3:0] budget_slot_index;
  store_t select_base;
  logic [2:0] select_tile;
  logic [3:0] select_slot_index;

  arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0] budgeting;
  logic [BANKS-1:0][ENGINE_LANES-1:0] budget_early_stale;
  logic [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] budget_row_needs;
  logic [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] budget_column_needs;
  logic [BANKS-1:0][MATRIX_W-1:0] budget_far_row_hits;
  logic [BANKS-1:0][MATRIX_W-1:0] budget_far_column_hits;

  arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0] selecting;
  arbiter_flip_t [BANKS-1:0][ENGINE_LANES-1:0][1:0] select_flips;
  logic [BANKS-1:0][ENGINE_LANES-1:0] select_admitted;
  logic [BANKS-1:0][ENGINE_LANES-1:0] select_far_stale;
  logic [BANKS-1:0][MATRIX_W-1:0] select_row_hits;
  logic [BANKS-1:0][MATRIX_W-1:0] select_column_hits;
  logic [BANKS-2:0][ENGINE_LANES-1:0][ENGINE_LANES-1:0] select_conflicts;
  logic [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] select_row_before;
  logic [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] select_column_before;

  logic [BANKS-1:0][ENGINE_LANES-1:0] committed;

  // STAGES
  cfec_arbiter_check_stage u_check (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .issue                 (issue),
      .candidates            (candidates),
      .select_flips          (select_flips),
      .lookup_parity         (commit.lookup_parity),
      .lookup_tile           (commit.lookup_tile),
      .lookup_store          (commit.lookup_store),
      .lookup_touched        (commit.lookup_touched),
      .budget_tile           (budget_tile),
      .budget_slot_index     (budget_slot_index),
      .select_base           (select_base),
      .select_tile           (select_tile),
      .select_slot_index     (select_slot_index),
      .budgeting             (budgeting),
      .budget_early_stale    (budget_early_stale),
      .budget_row_needs      (budget_row_needs),
      .budget_column_needs   (budget_column_needs),
      .budget_far_row_hits   (budget_far_row_hits),
      .budget_far_column_hits(budget_far_column_hits),
      .engine_decodes        (engine_decodes)
  );

  cfec_arbiter_budget_stage u_budget (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .advance               (issue.advance),
      .budgeting             (budgeting),
      .budget_tile           (budget_tile),
      .budget_slot_index     (budget_slot_index),
      .budget_early_stale    (budget_early_stale),
      .budget_row_needs      (budget_row_needs),
      .budget_column_needs   (budget_column_needs),
      .budget_far_row_hits   (budget_far_row_hits),
      .budget_far_column_hits(budget_far_column_hits),
      .committed             (committed),
      .selecting             (selecting),
      .select_flips          (select_flips),
      .select_admitted       (select_admitted),
      .select_far_stale      (select_far_stale),
      .select_row_hits       (select_row_hits),
      .select_column_hits    (select_column_hits),
      .select_conflicts      (select_conflicts),
      .select_row_before     (select_row_before),
      .select_column_before  (select_column_before)
  );

  cfec_arbiter_select_stage u_select (
      .clk                 (clk),
      .rst_n               (rst_n),
      .advance             (issue.advance),
      .selecting           (selecting),
      .select_base         (select_base),
      .select_tile         (select_tile),
      .select_slot_index   (select_slot_index),
      .select_admitted     (select_admitted),
      .select_far_stale    (select_far_stale),
      .select_row_hits     (select_row_hits),
      .select_column_hits  (select_column_hits),
      .select_conflicts    (select_conflicts),
      .select_row_before   (select_row_before),
      .select_column_before(select_column_before),
      .committed           (committed),
      .flips               (flips),
      .own_valid           (commit.own_valid),
      .own_syndrome        (commit.own_syndrome),
      .own_store           (commit.own_store),
      .own_tile            (commit.own_tile),
      .cross_valid         (commit.cross_valid),
      .cross_store         (commit.cross_store),
      .cross_entry         (commit.cross_entry),
      .cross_syndrome      (commit.cross_syndrome),
      .w0_flip             (commit.w0_flip),
      .w0_slot             (commit.w0_slot),
      .flip_writes         (flip_writes)
  );

endmodule
