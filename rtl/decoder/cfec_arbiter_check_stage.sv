// Check stage of the commit arbiter: read context, candidate capture and the early stale check.
module cfec_arbiter_check_stage
  import cfec_pkg::*;
#(
    localparam int COUNT_W  = $clog2(COMMIT_BUDGET + 1),
    localparam int MATRIX_W = ENGINE_LANES * ENGINE_LANES
) (
    input logic clk,
    input logic rst_n,

    cfec_issue_if.follower    issue,
    cfec_candidate_if.arbiter candidates[BANKS],

    // Select stage flips, for their hits on this tile
    input arbiter_flip_t [BANKS-1:0][ENGINE_LANES-1:0][1:0] select_flips,

    // Touched lookup
    output logic                                 lookup_parity,
    output logic   [      2:0]                   lookup_tile,
    output store_t [BANKS-1:0]                   lookup_store,
    input  logic   [BANKS-1:0][ENGINE_LANES-1:0] lookup_touched,

    // Read context of the later stages
    output logic   [2:0] budget_tile,
    output logic   [3:0] budget_slot_index,
    output store_t       select_base,
    output logic   [2:0] select_tile,
    output logic   [3:0] select_slot_index,

    // Budget stage registers
    output arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0]              budgeting,
    output logic            [BANKS-1:0][ENGINE_LANES-1:0]              budget_early_stale,
    output logic            [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] budget_row_needs,
    output logic            [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] budget_column_needs,
    output logic            [BANKS-1:0][    MATRIX_W-1:0]              budget_far_row_hits,
    output logic            [BANKS-1:0][    MATRIX_W-1:0]              budget_far_column_hits,

    output logic [$clog2(ENGINES+1)-1:0] engine_decodes
);

  localparam int CONTEXT_STAGES = DECODE_DEPTH;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MATRIX_W-1:0] flat_matrix_t;
  typedef arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0] decode_array_t;
  typedef logic [BANKS-1:0][ENGINE_LANES-1:0] lane_mask_t;

  typedef struct packed {
    store_t base;  // store of pair 0 at the read
    logic [2:0] tile;
    logic [3:0] slot_index;
  } context_t;

  function automatic count_t part_need(input arbiter_flip_t [1:0] flip, input logic row_part);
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

  assign candidate_reads = reads[READ_STAGES-1];
  assign check_context = contexts[CONTEXT_STAGES-3];
  assign budget_tile = contexts[CONTEXT_STAGES-2].tile;
  assign budget_slot_index = contexts[CONTEXT_STAGES-2].slot_index;
  assign select_base = contexts[CONTEXT_STAGES-1].base;
  assign select_tile = contexts[CONTEXT_STAGES-1].tile;
  assign select_slot_index = contexts[CONTEXT_STAGES-1].slot_index;

  // A shift lies between reads two slots apart
  logic check_far_shift;  // check stage and select stage

  assign check_far_shift = check_context.slot_index < 4'd2;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          checking[bank][lane].valid  <= 1'b0;
          budgeting[bank][lane].valid <= 1'b0;
        end
      end
    end else if (issue.advance) begin
      checking  <= arriving;
      budgeting <= checking;
    end
  end

  // FLIP LANES
  // The select stage holds the read of slot t-2, whose commit lands at the end
  // of slot t+9, so its flips are decoded to lanes of the check tile here.
  flat_matrix_t [BANKS-1:0] far_row_lanes;
  flat_matrix_t [BANKS-1:1] far_column_lanes;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_decode_bank
    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_decode_lane
      logic [1:0] select_valid;
      logic [1:0] select_row_part;
      row_t [1:0] select_offset;
      logic [ENGINE_LANES-1:0] far_row;

      for (genvar index = 0; index < 2; index++) begin : g_flip
        assign select_valid[index] = select_flips[bank][lane][index].valid;
        assign select_row_part[index] = select_flips[bank][lane][index].row_part;
        assign select_offset[index] = select_flips[bank][lane][index].offset;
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

      assign far_row_lanes[bank][lane*ENGINE_LANES+:ENGINE_LANES] = far_row;

      if (bank > 0) begin : g_column
        logic [ENGINE_LANES-1:0] far_column;

        cfec_arbiter_flip_decode #(
            .ROW_PART(1'b0)
        ) u_far (
            .flip_valid   (select_valid),
            .flip_row_part(select_row_part),
            .flip_offset  (select_offset),
            .tile         (check_context.tile),
            .lanes        (far_column)
        );

        assign far_column_lanes[bank][lane*ENGINE_LANES+:ENGINE_LANES] = far_column;
      end
    end
  end

  // CHECK STAGE
  // Updates that landed up to the end of slot t+8 come from the touched flags.
  lane_mask_t early_stale;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] row_needs;
  count_t [BANKS-1:0][ENGINE_LANES-1:0] column_needs;
  flat_matrix_t [BANKS-1:0] far_row_hits;  // [bank][source lane][lane]
  flat_matrix_t [BANKS-1:0] far_column_hits;

  assign lookup_parity = check_context.slot_index[3];
  assign lookup_tile   = check_context.tile;
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      lookup_store[bank] = store_t'(int'(check_context.base) + bank);
    end
  end

  assign early_stale = lookup_touched;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        row_needs[bank][lane] = part_need(checking[bank][lane].flip, 1'b1);
        column_needs[bank][lane] = part_need(checking[bank][lane].flip, 1'b0);
      end
    end
  end

  cfec_arbiter_stale_route #(
      .WIDTH(MATRIX_W)
  ) u_far_hits (
      .after_shift   (check_far_shift),
      .row_updates   (far_row_lanes),
      .column_updates(far_column_lanes),
      .row_stale     (far_row_hits),
      .column_stale  (far_column_hits)
  );

  always_ff @(posedge clk) begin
    if (issue.advance) begin
      budget_early_stale <= early_stale;
      budget_row_needs <= row_needs;
      budget_column_needs <= column_needs;
      budget_far_row_hits <= far_row_hits;
      budget_far_column_hits <= far_column_hits;
    end
  end

  // ACTIVITY
  logic [$clog2(ENGINES+1)-1:0] arriving_count;

  cfec_arbiter_popcount #(
      .COUNT(ENGINES)
  ) u_decode_count (
      .bits (arriving_decoded),
      .total(arriving_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_decodes <= '0;
    end else begin
      engine_decodes <= issue.advance ? arriving_count : '0;
    end
  end

endmodule
