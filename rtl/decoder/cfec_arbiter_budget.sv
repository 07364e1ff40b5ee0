// Flip budget of one bank: lanes in increasing order, a decode that does not fit is dropped whole.
module cfec_arbiter_budget
  import cfec_pkg::*;
#(
    localparam int COUNT_W = $clog2(COMMIT_BUDGET + 1)
) (
    input  logic [ENGINE_LANES-1:0]              eligible,
    input  logic [ENGINE_LANES-1:0][COUNT_W-1:0] row_needs,
    input  logic [ENGINE_LANES-1:0][COUNT_W-1:0] column_needs,
    output logic [ENGINE_LANES-1:0]              admitted,
    output logic [ENGINE_LANES-1:0][COUNT_W-1:0] row_before,    // row flips of the lanes below
    output logic [ENGINE_LANES-1:0][COUNT_W-1:0] column_before
);

  localparam int DECODE_FLIPS = 2;
  localparam int SAFE_LANES = COMMIT_BUDGET / DECODE_FLIPS;
  localparam int FREE_LANES = (ENGINE_LANES < SAFE_LANES) ? ENGINE_LANES : SAFE_LANES;
  localparam int GROUP_LANES = 4;
  localparam int LANE_GROUPS = (ENGINE_LANES - FREE_LANES) / GROUP_LANES;
  localparam int FREE_SUMS = (LANE_GROUPS > 0) ? FREE_LANES + 1 : FREE_LANES;
  localparam int LEVELS = COMMIT_BUDGET + 1;  // used flips 0 .. COMMIT_BUDGET
  localparam int STARTS = LEVELS * LEVELS;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LEVELS-1:0] level_t;  // used flips, one-hot

  if (FREE_LANES + LANE_GROUPS * GROUP_LANES != ENGINE_LANES) begin : g_lanes_check
    $error("ENGINE_LANES must be COMMIT_BUDGET / 2 plus a multiple of four");
  end

  // FREE LANES
  // The lowest COMMIT_BUDGET / 2 lanes are admitted whenever they are eligible.
  // A decode flips two bits at most, so the lanes below one of them cannot have
  // used more than COMMIT_BUDGET - 2 of either part.
  count_t [FREE_SUMS-1:0] free_row_taken;
  count_t [FREE_SUMS-1:0] free_column_taken;
  count_t [FREE_SUMS-1:0] free_row_below;
  count_t [FREE_SUMS-1:0] free_column_below;

  for (genvar lane = 0; lane < FREE_SUMS; lane++) begin : g_free_taken
    if (lane < FREE_LANES) begin : g_lane
      assign free_row_taken[lane] = eligible[lane] ? row_needs[lane] : '0;
      assign free_column_taken[lane] = eligible[lane] ? column_needs[lane] : '0;
    end else begin : g_total
      assign free_row_taken[lane] = '0;
      assign free_column_taken[lane] = '0;
    end
  end

  cfec_arbiter_prefix_count #(
      .COUNT(FREE_SUMS),
      .SUM_W(COUNT_W)
  ) u_row_prefix (
      .values(free_row_taken),
      .below (free_row_below)
  );

  cfec_arbiter_prefix_count #(
      .COUNT(FREE_SUMS),
      .SUM_W(COUNT_W)
  ) u_column_prefix (
      .values(free_column_taken),
      .below (free_column_below)
  );

  for (genvar lane = 0; lane < FREE_LANES; lane++) begin : g_free
    assign admitted[lane] = eligible[lane];
    assign row_before[lane] = free_row_below[lane];
    assign column_before[lane] = free_column_below[lane];
  end

  // SCANNED GROUPS
  // Every group is worked out from each budget that the lanes below can leave
  // it, and the budget they did leave picks one. The used counts pass between
  // groups one-hot, so that no compare sits on the carry path.
  if (LANE_GROUPS > 0) begin : g_scan
    level_t [LANE_GROUPS-1:0] carry_row;
    level_t [LANE_GROUPS-1:0] carry_column;

    for (genvar level = 0; level < LEVELS; level++) begin : g_free_carry
      assign carry_row[0][level] = free_row_below[FREE_LANES] == count_t'(level);
      assign carry_column[0][level] = free_column_below[FREE_LANES] == count_t'(level);
    end

    for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
      localparam int BASE = FREE_LANES + group * GROUP_LANES;
      localparam int REACH = DECODE_FLIPS * BASE;  // row + column used at the group start

      logic [GROUP_LANES-1:0][STARTS-1:0] start_admitted;
      logic [GROUP_LANES-1:0][COUNT_W-1:0][STARTS-1:0] start_row_before;
      logic [GROUP_LANES-1:0][COUNT_W-1:0][STARTS-1:0] start_column_before;
      // The counts left by the last group are not needed
      /* verilator lint_off UNUSEDSIGNAL */
      logic [LEVELS-1:0][STARTS-1:0] start_row_end;
      logic [LEVELS-1:0][STARTS-1:0] start_column_end;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [STARTS-1:0] start_hot;

      for (genvar row_start = 0; row_start < LEVELS; row_start++) begin : g_row
        for (genvar column_start = 0; column_start < LEVELS; column_start++) begin : g_column
          localparam int START = row_start * LEVELS + column_start;

          if (row_start + column_start <= REACH) begin : g_start
            count_t [  GROUP_LANES:0] row_used;
            count_t [  GROUP_LANES:0] column_used;
            logic   [GROUP_LANES-1:0] fits;

            assign row_used[0] = count_t'(row_start);
            assign column_used[0] = count_t'(column_start);

            for (genvar member = 0; member < GROUP_LANES; member++) begin : g_member
              cfec_arbiter_budget_lane u_lane (
                  .eligible   (eligible[BASE+member]),
                  .row_need   (row_needs[BASE+member]),
                  .column_need(column_needs[BASE+member]),
                  .row_used   (row_used[member]),
                  .column_used(column_used[member]),
                  .fits       (fits[member]),
                  .row_next   (row_used[member+1]),
                  .column_next(column_used[member+1])
              );

              assign start_admitted[member][START] = fits[member];
              for (genvar bit_index = 0; bit_index < COUNT_W; bit_index++) begin : g_bit
                assign start_row_before[member][bit_index][START] = row_used[member][bit_index];
                assign start_column_before[member][bit_index][START] =
                    column_used[member][bit_index];
              end
            end

            for (genvar level = 0; level < LEVELS; level++) begin : g_end
              assign start_row_end[level][START] = row_used[GROUP_LANES] == count_t'(level);
              assign start_column_end[level][START] = column_used[GROUP_LANES] == count_t'(level);
            end
          end else begin : g_unreachable
            for (genvar member = 0; member < GROUP_LANES; member++) begin : g_member
              assign start_admitted[member][START] = 1'b0;
              for (genvar bit_index = 0; bit_index < COUNT_W; bit_index++) begin : g_bit
                assign start_row_before[member][bit_index][START] = 1'b0;
                assign start_column_before[member][bit_index][START] = 1'b0;
              end
            end

            for (genvar level = 0; level < LEVELS; level++) begin : g_end
              assign start_row_end[level][START] = 1'b0;
              assign start_column_end[level][START] = 1'b0;
            end
          end

          assign start_hot[START] = carry_row[group][row_start] && carry_column[group][column_start];
        end
      end

      // Carry select
      for (genvar member = 0; member < GROUP_LANES; member++) begin : g_pick
        assign admitted[BASE+member] = |(start_hot & start_admitted[member]);
        for (genvar bit_index = 0; bit_index < COUNT_W; bit_index++) begin : g_bit
          assign row_before[BASE+member][bit_index] =
              |(start_hot & start_row_before[member][bit_index]);
          assign column_before[BASE+member][bit_index] =
              |(start_hot & start_column_before[member][bit_index]);
        end
      end

      if (group + 1 < LANE_GROUPS) begin : g_carry
        for (genvar level = 0; level < LEVELS; level++) begin : g_level
          assign carry_row[group+1][level] = |(start_hot & start_row_end[level]);
          assign carry_column[group+1][level] = |(start_hot & start_column_end[level]);
        end
      end
    end
  end

endmodule
