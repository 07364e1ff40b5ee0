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
  localparam int GROUP_LANES = (ENGINE_LANES < 4) ? ENGINE_LANES : 4;
  localparam int LANE_GROUPS = ENGINE_LANES / GROUP_LANES;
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

  function automatic int entry_of(input logic [2:0] tile, input int lane_index);
    return int'(tile) * ENGINE_LANES + lane_index;
  endfunction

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
  context_t select_context;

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
      engine_decodes <= '0;
    end else begin
      engine_decodes <= issue.advance ? $bits(engine_decodes)'($countones(arriving_decoded)) : '0;
    end
  end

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
  lane_mask_t   early_stale;
  lane_matrix_t row_hits;  // [bank][source lane][lane]
  lane_matrix_t column_hits;
  lane_matrix_t same_slot_conflicts;  // [bank b][lane of b][lane of b+1]
  logic         check_after_shift;

  assign check_after_shift = check_context.slot_index == '0;

  assign commit.lookup_parity = check_context.slot_index[3];
  assign commit.lookup_tile = check_context.tile;
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      commit.lookup_store[bank] = store_t'(int'(check_context.base) + bank);
    end
  end

  always_comb begin
    early_stale = commit.lookup_touched;
    row_hits = '0;
    column_hits = '0;
    same_slot_conflicts = '0;

    for (int bank = 0; bank < BANKS; bank++) begin
      int row_source;
      int column_source;
      row_source = bank - 1 + int'(check_after_shift);
      column_source = bank + 1 + int'(check_after_shift);

      for (int source_lane = 0; source_lane < ENGINE_LANES; source_lane++) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          for (int index = 0; index < 2; index++) begin
            if (row_source >= 0) begin
              if (selecting[row_source][source_lane].flip[index].valid
                  && selecting[row_source][source_lane].flip[index].row_part
                  && int'(selecting[row_source][source_lane].flip[index].offset)
                  == entry_of(
                      check_context.tile, lane
                  )) begin
                row_hits[bank][source_lane][lane] = 1'b1;
              end
            end
            if (column_source < BANKS) begin
              if (selecting[column_source][source_lane].flip[index].valid
                  && !selecting[column_source][source_lane].flip[index].row_part
                  && int'(selecting[column_source][source_lane].flip[index].offset)
                  == entry_of(
                      check_context.tile, lane
                  )) begin
                column_hits[bank][source_lane][lane] = 1'b1;
              end
            end
          end
        end
      end
    end

    // Bank b and b+1 share only the diagonal tile of W(b+1)
    for (int bank = 0; bank < BANKS - 1; bank++) begin
      for (int lower = 0; lower < ENGINE_LANES; lower++) begin
        for (int upper = 0; upper < ENGINE_LANES; upper++) begin
          for (int index = 0; index < 2; index++) begin
            if (checking[bank][lower].flip[index].valid
                && checking[bank][lower].flip[index].row_part
                && int'(checking[bank][lower].flip[index].offset)
                == entry_of(
                    check_context.tile, upper
                )) begin
              same_slot_conflicts[bank][lower][upper] = 1'b1;
            end
            if (checking[bank+1][upper].flip[index].valid
                && !checking[bank+1][upper].flip[index].row_part
                && int'(checking[bank+1][upper].flip[index].offset)
                == entry_of(
                    check_context.tile, lower
                )) begin
              same_slot_conflicts[bank][lower][upper] = 1'b1;
            end
          end
        end
      end
    end
  end

  lane_mask_t   select_early_stale;
  lane_matrix_t select_row_hits;
  lane_matrix_t select_column_hits;
  lane_matrix_t select_conflicts;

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
  lane_mask_t late_stale;
  lane_mask_t eligible;
  lane_mask_t admitted;  // after rules 1 and 2
  lane_mask_t granted;  // after rule 3
  budget_t [BANKS-1:0][ENGINE_LANES-1:0] budget_before;
  logic select_after_shift;

  assign select_after_shift = select_context.slot_index == '0;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      int row_source;
      int column_source;
      row_source = bank - 1 + int'(select_after_shift);
      column_source = bank + 1 + int'(select_after_shift);
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        late_stale[bank][lane] = 1'b0;
        for (int source_lane = 0; source_lane < ENGINE_LANES; source_lane++) begin
          if (row_source >= 0 && committed[row_source][source_lane]
              && select_row_hits[bank][source_lane][lane]) begin
            late_stale[bank][lane] = 1'b1;
          end
          if (column_source < BANKS && committed[column_source][source_lane]
              && select_column_hits[bank][source_lane][lane]) begin
            late_stale[bank][lane] = 1'b1;
          end
        end
        row_needs[bank][lane] = part_need(selecting[bank][lane].flip, 1'b1);
        column_needs[bank][lane] = part_need(selecting[bank][lane].flip, 1'b0);
        eligible[bank][lane] = selecting[bank][lane].valid && !select_early_stale[bank][lane]
            && !late_stale[bank][lane];
      end
    end
  end

  // Budget in lane order. Groups of lanes after the first are worked out for
  // every starting budget in parallel and picked by the budget left by the
  // groups before, which keeps the scan within one clock.
  always_comb begin
    admitted = '0;
    budget_before = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      budget_t carry;
      carry = '0;
      for (int group = 0; group < LANE_GROUPS; group++) begin
        budget_t group_out;
        group_out = '0;
        for (int row_start = 0; row_start <= COMMIT_BUDGET; row_start++) begin
          for (int column_start = 0; column_start <= COMMIT_BUDGET; column_start++) begin
            budget_t state;
            logic pick;
            state.row = count_t'(row_start);
            state.column = count_t'(column_start);
            pick = carry == state;
            for (int member = 0; member < GROUP_LANES; member++) begin
              int   lane;
              int   row_total;
              int   column_total;
              logic fits;
              lane = group * GROUP_LANES + member;
              row_total = int'(state.row) + int'(row_needs[bank][lane]);
              column_total = int'(state.column) + int'(column_needs[bank][lane]);
              fits = eligible[bank][lane] && row_total <= COMMIT_BUDGET
                  && column_total <= COMMIT_BUDGET;
              budget_before[bank][lane] |= pick ? state : '0;
              admitted[bank][lane] |= pick && fits;
              if (fits) begin
                state.row = count_t'(row_total);
                state.column = count_t'(column_total);
              end
            end
            group_out |= pick ? state : '0;
          end
        end
        carry = group_out;
      end
    end
  end

  always_comb begin
    granted = admitted;
    for (int bank = 0; bank < BANKS - 1; bank++) begin
      for (int upper = 0; upper < ENGINE_LANES; upper++) begin
        for (int lower = 0; lower < ENGINE_LANES; lower++) begin
          if (admitted[bank][lower] && select_conflicts[bank][lower][upper]) begin
            granted[bank+1][upper] = 1'b0;
          end
        end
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

  always_ff @(posedge clk) begin
    if (issue.advance) begin
      commit_base <= select_context.base;
      commit_tile <= select_context.tile;
      commit_decodes <= selecting;
      commit_budget_before <= budget_before;
    end
  end

  // COMMIT PORTS
  // Flip j of a part of a bank goes to port j of that part, counting from the
  // budget the lanes before it used.
  lane_mask_t applying;

  assign applying = pending ? committed : '0;

  always_comb begin
    flips.valid = '0;
    flips.slot = '0;
    flips.row = '0;
    flips.column = '0;
    commit.cross_valid = '0;
    commit.cross_entry = '0;
    commit.cross_syndrome = '0;

    for (int bank = 0; bank < BANKS; bank++) begin
      for (int part = 0; part < PARTS; part++) begin
        logic   row_part;
        store_t cross_store;
        slot_t  flip_slot;
        row_part = part == FLIP_ROW_PART;
        cross_store = row_part ? store_t'(int'(commit_base) + bank + 1)
            : store_t'(int'(commit_base) + bank + STORES - 1);
        flip_slot = row_part ? slot_t'(int'(commit_base) + bank)
            : slot_t'(int'(commit_base) + bank + SLOTS - 1);

        for (int index = 0; index < COMMIT_BUDGET; index++) begin
          commit.cross_store[flip_port(bank, part, index)] = cross_store;
          flips.slot[flip_port(bank, part, index)] = flip_slot;
        end

        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          int entry;
          int port_index;
          entry = entry_of(commit_tile, lane);
          port_index = row_part ? int'(commit_budget_before[bank][lane].row)
              : int'(commit_budget_before[bank][lane].column);
          for (int index = 0; index < 2; index++) begin
            flip_t flip;
            int port;
            flip = commit_decodes[bank][lane].flip[index];
            port = flip_port(bank, part, port_index);
            if (applying[bank][lane] && flip.valid && flip.row_part == row_part) begin
              flips.valid[port] = 1'b1;
              flips.row[port] = row_part ? row_t'(entry) : flip.offset;
              flips.column[port] = row_part ? flip.offset : row_t'(entry);
              // W(b) of bank 0 has no pair below it in the window
              commit.cross_valid[port] = row_part || bank != 0;
              commit.cross_entry[port] = flip.offset;
              commit.cross_syndrome[port] = row_part ? POSITION_SYNDROMES[entry]
                  : POSITION_SYNDROMES[N+entry];
              port_index++;
            end
          end
        end
      end
    end
  end

  always_comb begin
    commit.own_tile = commit_tile;
    commit.w0_flip  = 1'b0;
    commit.w0_slot  = slot_t'(int'(commit_base) + SLOTS - 1);
    for (int bank = 0; bank < BANKS; bank++) begin
      commit.own_store[bank] = store_t'(int'(commit_base) + bank);
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        commit.own_valid[bank][lane] = applying[bank][lane];
        commit.own_syndrome[bank][lane] = commit_decodes[bank][lane].syndrome;
      end
    end
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      if (applying[0][lane] && part_need(commit_decodes[0][lane].flip, 1'b0) != '0) begin
        commit.w0_flip = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_writes <= '0;
    end else begin
      flip_writes <= $bits(flip_writes)'($countones(flips.valid));
    end
  end

endmodule
