// Window scheduler: block roles, issue slots, gating, retirement and block flags.
module cfec_sched
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    cfec_fill_if.sink fill,
    cfec_cfg_if.unit cfg,
    cfec_issue_if.scheduler issue,
    cfec_store_ctrl_if.scheduler store_control,
    cfec_commit_if.scheduler commit_flags,
    cfec_window_ctrl_if.scheduler window_control,
    input logic drain_first_group,  // row group 0 leaves the window
    cfec_block_if.source block,
    output logic [BANKS-1:0] bank_clock_enable
);

  localparam int LAST_WRITE = WRITES_PER_BLOCK - 1;
  localparam int LAST_SLOT = ISSUE_SLOTS - 1;
  localparam int SECOND_ITERATION = TILES;
  localparam int LAST_FRAME_BLOCK = BLOCKS_PER_FRAME - 1;

  typedef struct packed {
    logic held;  // completely filled
    logic start;  // first block after reset or a discontinuity
    logic erased;
    logic w0_flip;  // bank 0 column-part flip while in W0
    logic row_pair_failed;  // pair with its predecessor retired nonzero
    logic before_missed;  // below the filling slot at the first write of a missed frame
    logic frame_start;
    logic [2:0] frame_block;
    logic three_core;  // core count of the frame the block came from
  } block_state_t;

  block_state_t [SLOTS-1:0] blocks;
  slot_t fill_block;  // slot of the block being filled
  logic issuing;
  logic [3:0] slot_index;
  logic [BANKS-1:0] gated;
  logic early_end;
  logic first_block;
  logic [2:0] last_frame_block;

  logic fill_first;
  logic fill_last;

  assign fill_first = fill.valid && fill.write_index == 4'd0;
  assign fill_last  = fill.valid && fill.write_index == 4'(LAST_WRITE);

  // SHIFT
  // A forced shift passes over the filling slot while the window flushes. It
  // is taken in a clock without a write once slot 15 is issued, so the next
  // clock is slot 0, exactly as after a completing write.
  logic flushing;  // from the flush strobe to the first write of the next block
  logic forced_shift;
  logic shift;  // the next clock is slot 0 with new roles

  assign forced_shift = (flushing || fill.flush) && !fill.valid
      && (!issuing || slot_index == 4'(LAST_SLOT));
  assign shift = fill_last || forced_shift;

  always_ff @(posedge clk) begin
    if (!rst_n || fill_first) begin
      flushing <= 1'b0;
    end else if (fill.flush) begin
      flushing <= 1'b1;
    end
  end

  // ROLES
  slot_t [BANKS-1:0] pair_store;
  slot_t [BANKS-1:0] older_slot;
  slot_t leaving_slot;
  slot_t successor_slot;
  store_t retiring_store;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      pair_store[bank] = slot_t'(int'(fill_block) + SLOTS - BANKS + bank);
      older_slot[bank] = slot_t'(int'(fill_block) + SLOTS - BANKS - 1 + bank);
    end
    leaving_slot   = slot_t'(fill_block + slot_t'(1));
    successor_slot = slot_t'(fill_block + slot_t'(2));
    retiring_store = store_t'(fill_block + slot_t'(2));
  end

  assign store_control.leading_store = store_t'(fill_block);
  assign store_control.accumulator_store = store_t'(fill_block + slot_t'(1));

  // ISSUE
  // Gating decides at slot 0 and 8 on the registered zero flags. The leading
  // store took fill writes up to the shift, which its flag does not show yet,
  // so bank 4 is never gated at slot 0.
  logic [BANKS-1:0] pair_ready;
  logic [BANKS-1:0] gated_now;
  logic [BANKS-1:0] gate_mask;
  logic [BANKS-1:0] pair_zero;
  logic iteration_start;
  logic early_now;
  logic reads_stopped;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      pair_ready[bank] = blocks[older_slot[bank]].held && blocks[pair_store[bank]].held
          && !blocks[pair_store[bank]].start;
      pair_zero[bank] = store_control.zero[pair_store[bank]];
    end
    iteration_start = slot_index[2:0] == 3'd0;
    gate_mask = {slot_index[3], {(BANKS - 1) {1'b1}}} & {BANKS{cfg.gate_enable}};
    gated_now = iteration_start ? (pair_zero & gate_mask) : gated;
    early_now = cfg.gate_enable && slot_index >= 4'(RETIRE_SLOT) && &pair_zero;
    reads_stopped = early_end || early_now;
  end

  assign issue.advance = issuing;
  assign issue.slot_index = slot_index;
  assign issue.tile = slot_index[2:0];
  assign issue.bank_read = {BANKS{issuing && !reads_stopped}} & pair_ready & ~gated_now;
  assign issue.bank_store = pair_store;
  assign issue.bank_newer = pair_store;
  assign issue.bank_older = older_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_block <= '0;
      issuing <= 1'b0;
      slot_index <= '0;
      gated <= '0;
      early_end <= 1'b0;
    end else begin
      if (shift) begin
        fill_block <= fill_block + slot_t'(1);
        issuing <= 1'b1;
        slot_index <= '0;
        early_end <= 1'b0;
      end else if (issuing) begin
        slot_index <= slot_index + 4'd1;
        issuing <= slot_index != 4'(LAST_SLOT);
        early_end <= reads_stopped;
      end
      if (issuing && iteration_start) begin
        gated <= gated_now;
      end
    end
  end

  // CLOCK ENABLES
  // Each enable is a flop that leads the read by one clock. It opens for every
  // ready pair before slot 0 and slot 8, where the gating decision is not
  // known yet, and then follows the reads, which stay the functional gate. A
  // bank keeps its clock on its own while a decode is in flight.
  logic [BANKS-1:0] ready_after_shift;
  logic [BANKS-1:0] bank_open;

  always_comb begin
    for (int bank = 0; bank < BANKS - 1; bank++) begin
      ready_after_shift[bank] = pair_ready[bank+1];
    end
    ready_after_shift[BANKS-1] = fill_last && blocks[pair_store[BANKS-1]].held
        && !blocks[fill_block].start;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_open <= '0;
    end else if (shift) begin
      bank_open <= ready_after_shift | {BANKS{!cfg.gate_enable}};
    end else if (issuing && slot_index == 4'(SECOND_ITERATION - 1)) begin
      bank_open <= pair_ready | {BANKS{!cfg.gate_enable}};
    end else if (issuing && slot_index != 4'(LAST_SLOT)) begin
      bank_open <= issue.bank_read | {BANKS{!cfg.gate_enable}};
    end else begin
      bank_open <= {BANKS{!cfg.gate_enable}};
    end
  end

  assign bank_clock_enable = bank_open;

  // RETIREMENT
  // The retiring pair is checked on its zero flag once the flag shows the last
  // late commit, and is cleared in the same slot, before it becomes the column
  // accumulator at the next shift.
  logic retire_slot;
  logic retire_failed;
  logic leaving_w0_flip;
  logic leaving_flagged;

  assign retire_slot = issuing && slot_index == 4'(RETIRE_SLOT);
  assign retire_failed = blocks[leaving_slot].held && blocks[successor_slot].held
      && !blocks[successor_slot].start && !store_control.zero[retiring_store];

  assign store_control.clear = retire_slot;
  assign store_control.clear_store = retiring_store;

  assign leaving_w0_flip = blocks[leaving_slot].w0_flip
      || (commit_flags.w0_flip && commit_flags.w0_slot == leaving_slot);
  assign leaving_flagged = blocks[leaving_slot].erased || blocks[leaving_slot].start
      || blocks[successor_slot].start || leaving_w0_flip || blocks[leaving_slot].row_pair_failed
      || blocks[leaving_slot].before_missed || retire_failed;

  // BLOCK STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks <= '0;
      first_block <= 1'b1;
      last_frame_block <= 3'(LAST_FRAME_BLOCK);
    end else begin
      if (forced_shift) begin
        blocks[fill_block] <= '{
            held: 1'b0,
            start: 1'b1,
            erased: 1'b0,
            w0_flip: 1'b0,
            row_pair_failed: 1'b0,
            before_missed: 1'b0,
            frame_start: 1'b0,
            frame_block: '0,
            three_core: 1'b0
        };
      end else if (fill_first) begin
        logic [2:0] frame_block;
        frame_block = (fill.frame_start || last_frame_block == 3'(LAST_FRAME_BLOCK))
            ? 3'd0 : last_frame_block + 3'd1;
        blocks[fill_block] <= '{
            held: 1'b0,
            start: first_block || fill.discontinuity,
            erased: fill.erased,
            w0_flip: 1'b0,
            row_pair_failed: 1'b0,
            before_missed: 1'b0,
            frame_start: fill.frame_start,
            frame_block: frame_block,
            three_core: fill.three_core
        };
        first_block <= 1'b0;
        last_frame_block <= frame_block;
      end else if (fill.valid) begin
        blocks[fill_block].erased <= blocks[fill_block].erased || fill.erased;
        blocks[fill_block].start  <= blocks[fill_block].start || fill.discontinuity;
        if (fill_last) begin
          blocks[fill_block].held <= 1'b1;
        end
      end

      if (commit_flags.w0_flip) begin
        blocks[commit_flags.w0_slot].w0_flip <= 1'b1;
      end
      if (retire_slot && retire_failed) begin
        blocks[successor_slot].row_pair_failed <= 1'b1;
      end

      // Frame below a missed frame
      if (fill_first && fill.frame_missed) begin
        for (int below = 1; below <= BLOCKS_PER_FRAME; below++) begin
          blocks[slot_t'(int'(fill_block) + SLOTS - below)].before_missed <= 1'b1;
        end
      end
    end
  end

  // DRAIN AND DESCRIPTOR
  logic  drain_start;
  slot_t drain_slot;
  logic  drain_flagged;
  logic  descriptor_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_start <= 1'b0;
      descriptor_pending <= 1'b0;
    end else begin
      drain_start <= retire_slot && blocks[leaving_slot].held;
      if (retire_slot && blocks[leaving_slot].held) begin
        descriptor_pending <= 1'b1;
      end else if (drain_first_group) begin
        descriptor_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retire_slot) begin
      drain_slot <= leaving_slot;
      drain_flagged <= leaving_flagged;
      block.frame_start <= blocks[leaving_slot].frame_start;
      block.frame_block <= blocks[leaving_slot].frame_block;
      block.three_core <= blocks[leaving_slot].three_core;
    end
  end

  // Show the descriptor with the first row group only. Held from the
  // retirement on, it would overlap the last row groups of the block before.
  assign block.valid = descriptor_pending && drain_first_group;
  assign block.flagged = drain_flagged;

  assign window_control.fill_slot = fill_block;
  assign window_control.drain_start = drain_start;
  assign window_control.drain_slot = drain_slot;

endmodule
