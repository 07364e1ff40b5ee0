// Proof harness that runs the commit arbiter and the syndrome store on free engine results.
module cfec_arbiter_harness
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_t            start_block,  // roles and slot after rst_n
    input logic [3:0]       start_slot,
    input logic [BANKS-1:0] bank_read,

    input logic  [BANKS-1:0][ENGINE_LANES-1:0]       candidate_valid,
    input synd_t [BANKS-1:0][ENGINE_LANES-1:0]       candidate_syndrome,
    input logic  [BANKS-1:0][ENGINE_LANES-1:0][1:0]  candidate_flip,
    input pos_t  [BANKS-1:0][ENGINE_LANES-1:0][1:0]  candidate_position,

    output logic [FLIP_PORTS-1:0] flip_valid,
    output logic [ $clog2(ENGINES+1)-1:0] engine_decodes,
    output logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes
);

  cfec_fill_if fill ();
  cfec_issue_if issue ();
  cfec_store_ctrl_if store_control ();
  cfec_commit_if commit ();
  cfec_flip_if flips ();
  cfec_candidate_if candidates[BANKS] ();

  synd_t [BANKS-1:0][ENGINE_LANES-1:0] read_syndromes;

  // ISSUE SLOTS
  // Intervals follow each other without idle clocks. Idle clocks move no
  // pipeline and no touched flag, so they add nothing here. rst_n starts the
  // slots and the roles anywhere, so that every slot and role is reached in
  // the first clocks after it.
  slot_t      fill_block;
  logic [3:0] slot_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_block <= start_block;
      slot_index <= start_slot;
    end else begin
      slot_index <= slot_index + 4'(1);
      if (slot_index == 4'(ISSUE_SLOTS - 1)) begin
        fill_block <= fill_block + slot_t'(1);
      end
    end
  end

  always_comb begin
    issue.advance = rst_n;
    issue.slot_index = slot_index;
    issue.tile = slot_index[2:0];
    issue.bank_read = bank_read & {BANKS{issue.advance}};
    for (int bank = 0; bank < BANKS; bank++) begin
      issue.bank_store[bank] = store_t'(fill_block + slot_t'(SLOTS - BANKS + bank));
      issue.bank_newer[bank] = fill_block + slot_t'(SLOTS - BANKS + bank);
      issue.bank_older[bank] = fill_block + slot_t'(SLOTS - BANKS - 1 + bank);
    end
  end

  // STORE ROLES
  // Fills and clears change syndromes only, never the touched flags, so they
  // are left out.
  assign fill.valid = 1'b0;
  assign fill.rows = '0;
  assign fill.write_index = '0;
  assign fill.block_start = 1'b0;
  assign fill.frame_start = 1'b0;
  assign fill.erased = 1'b0;
  assign fill.discontinuity = 1'b0;
  assign fill.frame_missed = 1'b0;
  assign fill.three_core = 1'b0;
  assign fill.rel_threshold = 2'd3;

  assign store_control.leading_store = store_t'(fill_block);
  assign store_control.accumulator_store = store_t'(fill_block + slot_t'(1));
  assign store_control.clear = 1'b0;
  assign store_control.clear_store = '0;

  // FREE ENGINE RESULTS
  // A t = 2 decode flips two distinct positions of its codeword
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign candidates[bank].valid = candidate_valid[bank];
    assign candidates[bank].decoded = candidate_valid[bank];
    assign candidates[bank].syndrome = candidate_syndrome[bank];
    assign candidates[bank].flip_valid = candidate_flip[bank];
    assign candidates[bank].position = candidate_position[bank];
    assign candidates[bank].tile = '0;
    assign candidates[bank].read_slot = '0;

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      m_positions_in_codeword :
      assume property (@(posedge clk)
          int'(candidate_position[bank][lane][0]) < CW_LEN
          && int'(candidate_position[bank][lane][1]) < CW_LEN);

      m_positions_differ :
      assume property (@(posedge clk)
          !(candidate_flip[bank][lane][0] && candidate_flip[bank][lane][1])
          || candidate_position[bank][lane][0] != candidate_position[bank][lane][1]);
    end
  end

  // UNITS
  cfec_synd_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill          (fill.sink),
      .issue         (issue.follower),
      .control       (store_control.store),
      .commit        (commit.store),
      .read_syndromes(read_syndromes)
  );

  cfec_commit_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue.follower),
      .candidates    (candidates),
      .flips         (flips.arbiter),
      .commit        (commit.arbiter),
      .engine_decodes(engine_decodes),
      .flip_writes   (flip_writes)
  );

  assign flip_valid = flips.valid;

  // READ CONTEXT
  // The arbiter carries the store and slot of each read along its pipeline.
  // They are asserted to follow the issue slots so that the induction never
  // starts from reads that no schedule makes.
  localparam int CONTEXT_STAGES = DECODE_DEPTH;

  logic [3:0] advances;  // since rst_n, saturating
  logic       contexts_follow;
  logic       first_clock = 1'b1;

  always_ff @(posedge clk) first_clock <= 1'b0;

  m_reset_first :
  assume property (@(posedge clk) !first_clock || !rst_n);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advances <= '0;
    end else if (advances != '1) begin
      advances <= advances + 4'(1);
    end
  end

  // After rst_n every stage holds its reset value until the first read
  // reaches it
  localparam int READ_STAGES = CONTEXT_STAGES - 3;

  // Tile and store of pair 0 of the read that many slots ago
  function automatic logic [2:0] contexts_tile(int age);
    return slot_index[2:0] - 3'(age + 1);
  endfunction

  function automatic store_t contexts_base(int age);
    slot_t read_block;
    read_block = fill_block - slot_t'(int'(slot_index) < age + 1);
    return store_t'(read_block + slot_t'(SLOTS - BANKS));
  endfunction

  always_comb begin
    contexts_follow = 1'b1;
    for (int stage = 0; stage < CONTEXT_STAGES; stage++) begin
      logic [3:0] read_slot;
      slot_t read_block;
      read_slot = slot_index - 4'(stage + 1);
      read_block = fill_block - slot_t'(int'(slot_index) < stage + 1);
      if (int'(advances) > stage) begin
        if (u_arbiter.u_check.contexts[stage].slot_index != read_slot
            || u_arbiter.u_check.contexts[stage].tile != read_slot[2:0]
            || u_arbiter.u_check.contexts[stage].base
            != store_t'(read_block + slot_t'(SLOTS - BANKS))) begin
          contexts_follow = 1'b0;
        end
      end else begin
        if (u_arbiter.u_check.contexts[stage] != '0
            || (stage < READ_STAGES && u_arbiter.u_check.reads[stage] != '0)) begin
          contexts_follow = 1'b0;
        end
      end
    end
    if (int'(advances) > CONTEXT_STAGES
        && (u_arbiter.u_select.commit_tile != contexts_tile(CONTEXT_STAGES)
        || u_arbiter.u_select.commit_base != contexts_base(CONTEXT_STAGES))) begin
      contexts_follow = 1'b0;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        if ((int'(advances) <= READ_STAGES && u_arbiter.u_check.checking[bank][lane].valid)
            || (int'(advances) <= READ_STAGES + 1 && u_arbiter.budgeting[bank][lane].valid)
            || (int'(advances) <= READ_STAGES + 2 && u_arbiter.selecting[bank][lane].valid)
            || (int'(advances) <= READ_STAGES + 2 && u_arbiter.select_admitted[bank][lane])
            || (int'(advances) <= READ_STAGES + 3 && u_arbiter.committed[bank][lane])) begin
          contexts_follow = 1'b0;
        end
      end
    end
  end

  a_contexts_follow_slots :
  assert property (@(posedge clk) !rst_n || contexts_follow);

  // STALE MARKS
  // While the watched position's last flip is less than DECODE_DEPTH + 1 slots
  // old, every decode of either of its codewords that was read in or before
  // the slot of that flip carries a mark that will drop it: the touched flag
  // of its parity until the lookup, then the early stale flag, the late stale
  // flag of two slots, and no grant. These marks make the induction close.
  localparam int COMMIT_STAGE = CONTEXT_STAGES + 1;
  localparam int LANE_W = $clog2(ENGINE_LANES);

  logic [STORES-1:0][N-1:0][1:0] touched_flags;

  for (genvar store = 0; store < STORES; store++) begin : g_touched_store
    for (genvar entry = 0; entry < N; entry++) begin : g_touched_entry
      assign touched_flags[store][entry] =
          u_store.g_store[store].u_slot.g_entry[entry].u_entry.touched;
    end
  end

  logic       window_open;
  slot_t      watch_slot;
  row_t       watch_row;
  row_t       watch_column;
  logic [3:0] watch_age;  // slots since the flip, from 1
  logic       marks_hold;

  assign window_open = u_arbiter.u_flip_order_checker.window_open;
  assign watch_slot = u_arbiter.u_flip_order_checker.watch_slot;
  assign watch_row = u_arbiter.u_flip_order_checker.watch_row;
  assign watch_column = u_arbiter.u_flip_order_checker.watch_column;
  assign watch_age = 4'(u_arbiter.u_flip_order_checker.age);

  // The row codeword of a bit of slot s is entry row of store s, and its
  // column codeword is entry column of store s+1
  function automatic logic on_watch(store_t store, row_t entry);
    return (store == store_t'(watch_slot) && entry == watch_row)
        || (store == store_t'(watch_slot + slot_t'(1)) && entry == watch_column);
  endfunction

  always_comb begin
    marks_hold = 1'b1;
    for (int stage = 1; stage <= COMMIT_STAGE; stage++) begin
      store_t base;
      logic [2:0] tile;
      logic parity;
      base = contexts_base(stage - 1);
      tile = contexts_tile(stage - 1);
      parity = (slot_index - 4'(stage)) >= 4'(TILES);
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          store_t store;
          row_t entry;
          logic decode;
          logic marked;
          store = store_t'(base + store_t'(bank));
          entry = row_t'({tile, LANE_W'(lane)});
          decode = 1'b0;
          marked = 1'b1;
          if (stage <= READ_STAGES) begin
            decode = u_arbiter.u_check.reads[stage-1][bank];
            marked = touched_flags[store][entry][parity];
          end else if (stage == READ_STAGES + 1) begin
            decode = u_arbiter.u_check.checking[bank][lane].valid;
            marked = touched_flags[store][entry][parity];
          end else if (stage == READ_STAGES + 2) begin
            decode = u_arbiter.budgeting[bank][lane].valid;
            marked = u_arbiter.budget_early_stale[bank][lane];
          end else if (stage == READ_STAGES + 3) begin
            decode = u_arbiter.select_admitted[bank][lane];
            marked = u_arbiter.select_far_stale[bank][lane];
          end else begin
            decode = u_arbiter.committed[bank][lane];
            marked = 1'b0;
          end
          if (window_open && stage > int'(watch_age)
              && on_watch(store, entry) && decode && !marked) begin
            marks_hold = 1'b0;
          end
        end
      end
    end
  end

  a_stale_marks :
  assert property (@(posedge clk) !rst_n || marks_hold);

  // The engine assumption holds on every decode in the arbiter, and the
  // budget stage counts the flips of its own decodes
  logic decodes_agree;
  logic budgets_agree;

  function automatic logic distinct(input logic [1:0] valid, input logic [1:0] row_part,
                                    input row_t [1:0] offset);
    return !(valid[0] && valid[1]) || row_part[0] != row_part[1] || offset[0] != offset[1];
  endfunction

  function automatic int needs(input logic [1:0] valid, input logic [1:0] row_part,
                               input logic part);
    return int'(valid[0] && row_part[0] == part) + int'(valid[1] && row_part[1] == part);
  endfunction

  always_comb begin
    decodes_agree = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        for (int stage = 0; stage < 4; stage++) begin
          logic decode;
          logic [1:0] valid;
          logic [1:0] row_part;
          row_t [1:0] offset;
          case (stage)
            0: decode = u_arbiter.u_check.checking[bank][lane].valid;
            1: decode = u_arbiter.budgeting[bank][lane].valid;
            2: decode = u_arbiter.selecting[bank][lane].valid;
            default: decode = u_arbiter.committed[bank][lane];
          endcase
          for (int index = 0; index < 2; index++) begin
            case (stage)
              0: begin
                valid[index] = u_arbiter.u_check.checking[bank][lane].flip[index].valid;
                row_part[index] = u_arbiter.u_check.checking[bank][lane].flip[index].row_part;
                offset[index] = u_arbiter.u_check.checking[bank][lane].flip[index].offset;
              end
              1: begin
                valid[index] = u_arbiter.budgeting[bank][lane].flip[index].valid;
                row_part[index] = u_arbiter.budgeting[bank][lane].flip[index].row_part;
                offset[index] = u_arbiter.budgeting[bank][lane].flip[index].offset;
              end
              2: begin
                valid[index] = u_arbiter.selecting[bank][lane].flip[index].valid;
                row_part[index] = u_arbiter.selecting[bank][lane].flip[index].row_part;
                offset[index] = u_arbiter.selecting[bank][lane].flip[index].offset;
              end
              default: begin
                valid[index] = u_arbiter.u_select.commit_decodes[bank][lane].flip[index].valid;
                row_part[index] =
                    u_arbiter.u_select.commit_decodes[bank][lane].flip[index].row_part;
                offset[index] = u_arbiter.u_select.commit_decodes[bank][lane].flip[index].offset;
              end
            endcase
          end
          if (decode && !distinct(valid, row_part, offset)) decodes_agree = 1'b0;
          if (stage == 1 && decode
              && (int'(u_arbiter.budget_row_needs[bank][lane]) != needs(valid, row_part, 1'b1)
              || int'(u_arbiter.budget_column_needs[bank][lane]) != needs(valid, row_part, 1'b0)))
          begin
            decodes_agree = 1'b0;
          end
        end
      end
    end
  end

  // The port offsets of the select stage count the admitted flips below
  always_comb begin
    budgets_agree = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      int row_below;
      int column_below;
      row_below = 0;
      column_below = 0;
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        logic [1:0] valid;
        logic [1:0] row_part;
        for (int index = 0; index < 2; index++) begin
          valid[index] = u_arbiter.selecting[bank][lane].flip[index].valid;
          row_part[index] = u_arbiter.selecting[bank][lane].flip[index].row_part;
        end
        if (u_arbiter.select_admitted[bank][lane]
            && (int'(u_arbiter.select_row_before[bank][lane]) != row_below
            || int'(u_arbiter.select_column_before[bank][lane]) != column_below)) begin
          budgets_agree = 1'b0;
        end
        if (u_arbiter.select_admitted[bank][lane]) begin
          row_below += needs(valid, row_part, 1'b1);
          column_below += needs(valid, row_part, 1'b0);
        end
      end
    end
  end

  a_stage_decodes_agree :
  assert property (@(posedge clk) !rst_n || decodes_agree && budgets_agree);

endmodule
