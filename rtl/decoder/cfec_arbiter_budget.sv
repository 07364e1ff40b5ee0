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

  localparam int GROUP_LANES = (ENGINE_LANES < 4) ? ENGINE_LANES : 4;
  localparam int LANE_GROUPS = ENGINE_LANES / GROUP_LANES;
  localparam int LEVELS = COMMIT_BUDGET + 1;  // used flips 0 .. COMMIT_BUDGET
  localparam int STARTS = LEVELS * LEVELS;

  typedef logic [COUNT_W-1:0] count_t;

  // GROUPS
  // Every group is worked out from each budget that the groups below can leave
  // it, and the budget they did leave picks one. A decode holds two flips at
  // most, so a group whose lanes below total L can start from row + column <= 2L.
  count_t [LANE_GROUPS-1:0] carry_row;
  count_t [LANE_GROUPS-1:0] carry_column;

  assign carry_row[0] = '0;
  assign carry_column[0] = '0;

  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    localparam int BASE = group * GROUP_LANES;
    localparam int REACH = 2 * BASE;

    logic [GROUP_LANES-1:0][STARTS-1:0] start_admitted;
    // The budget left by the last group is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    COUNT_W-1:0][STARTS-1:0] start_row_end;
    logic [    COUNT_W-1:0][STARTS-1:0] start_column_end;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [     LEVELS-1:0]             row_hot;
    logic [     LEVELS-1:0]             column_hot;
    logic [     STARTS-1:0]             start_hot;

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
          end

          for (genvar bit_index = 0; bit_index < COUNT_W; bit_index++) begin : g_end
            assign start_row_end[bit_index][START] = row_used[GROUP_LANES][bit_index];
            assign start_column_end[bit_index][START] = column_used[GROUP_LANES][bit_index];
          end
        end else begin : g_unreachable
          for (genvar member = 0; member < GROUP_LANES; member++) begin : g_member
            assign start_admitted[member][START] = 1'b0;
          end
          for (genvar bit_index = 0; bit_index < COUNT_W; bit_index++) begin : g_end
            assign start_row_end[bit_index][START] = 1'b0;
            assign start_column_end[bit_index][START] = 1'b0;
          end
        end

        assign start_hot[START] = row_hot[row_start] && column_hot[column_start];
      end
    end

    // Carry select
    for (genvar level = 0; level < LEVELS; level++) begin : g_hot
      assign row_hot[level] = carry_row[group] == count_t'(level);
      assign column_hot[level] = carry_column[group] == count_t'(level);
    end

    for (genvar member = 0; member < GROUP_LANES; member++) begin : g_admit
      assign admitted[BASE+member] = |(start_hot & start_admitted[member]);
    end

    if (group + 1 < LANE_GROUPS) begin : g_carry
      for (genvar bit_index = 0; bit_index < COUNT_W; bit_index++) begin : g_bit
        assign carry_row[group+1][bit_index] = |(start_hot & start_row_end[bit_index]);
        assign carry_column[group+1][bit_index] = |(start_hot & start_column_end[bit_index]);
      end
    end
  end

  // PORT OFFSETS
  count_t [ENGINE_LANES-1:0] row_taken;
  count_t [ENGINE_LANES-1:0] column_taken;

  for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_taken
    assign row_taken[lane] = admitted[lane] ? row_needs[lane] : '0;
    assign column_taken[lane] = admitted[lane] ? column_needs[lane] : '0;
  end

  cfec_arbiter_prefix_count #(
      .COUNT(ENGINE_LANES),
      .SUM_W(COUNT_W)
  ) u_row_prefix (
      .values(row_taken),
      .below (row_before)
  );

  cfec_arbiter_prefix_count #(
      .COUNT(ENGINE_LANES),
      .SUM_W(COUNT_W)
  ) u_column_prefix (
      .values(column_taken),
      .below (column_before)
  );

endmodule
