// Window memory of the decoder, eight block slots in rotation.
module cfec_window
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    cfec_fill_if.sink          fill,
    cfec_window_ctrl_if.window control,
    cfec_issue_if.follower     issue,
    cfec_rel_if.window         rel,
    cfec_flip_if.window        flips,
    cfec_drain_if.source       drain
);

  localparam int GROUP_W = $clog2(WRITES_PER_BLOCK);
  localparam int LAST_GROUP = WRITES_PER_BLOCK - 1;
  localparam int STRIPES = 4;  // RAMs per bank, one word of each per row write
  localparam int STRIPE_BITS = WRITE_BITS / STRIPES;
  localparam int BANK_DEPTH = SLOTS / 2 * WRITES_PER_BLOCK;
  localparam int BANK_ADDRESS_W = $clog2(BANK_DEPTH);
  localparam int HOLD_DEPTH = 2 * WRITES_PER_BLOCK;
  localparam int HOLD_ADDRESS_W = $clog2(HOLD_DEPTH);

  // Marks of a read at slot t reach the banks during slot t+7. The request
  // waits REQUEST_STAGES advances, and the selects and the output registers
  // take one advance each.
  localparam int LOOKUP_DELAY = 7;
  localparam int REQUEST_STAGES = LOOKUP_DELAY - 2;

  typedef logic [GROUP_W-1:0] group_t;

  // FILL STAGE
  logic                               fill_write;
  slot_t                              fill_slot;
  group_t                             fill_group;
  logic   [    WRITE_BITS-1:0]        fill_hard;
  logic   [ROWS_PER_WRITE-1:0][N-1:0] fill_marks;
  logic   [ROWS_PER_WRITE-1:0][N-1:0] fill_marks_next;
  logic   [    WRITE_BITS-1:0]        fill_hard_next;

  always_comb begin
    for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
      for (int column = 0; column < N; column++) begin
        fill_hard_next[offset*N+column] = fill.rows[offset][column][SOFT_W-1];
        fill_marks_next[offset][column] = fill.rel_threshold != '0
            && fill.rows[offset][column][MAG_W-1:0] >= fill.rel_threshold;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_write <= 1'b0;
    end else begin
      fill_write <= fill.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fill.valid) begin
      fill_slot  <= control.fill_slot;
      fill_group <= group_t'(fill.write_index);
      fill_hard  <= fill_hard_next;
      fill_marks <= fill_marks_next;
    end
  end

  // PRELOAD OF THE DRAIN BLOCK
  // The hard decisions of the leaving block are copied out of its bank right
  // after the shift, while the fill uses the other bank. The next block goes
  // into the same slot, and its fill can meet the drain in that bank. Slot 0
  // marks the shift, so a forced shift without a write starts it too.
  logic   shift;
  logic   preload_active;
  slot_t  preload_slot;
  group_t preload_group;

  assign shift = issue.advance && issue.slot_index == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preload_active <= 1'b0;
      preload_slot   <= '0;
      preload_group  <= '0;
    end else if (shift) begin
      preload_active <= 1'b1;
      preload_slot   <= control.fill_slot + slot_t'(1);
      preload_group  <= '0;
    end else if (preload_active) begin
      preload_active <= preload_group != group_t'(LAST_GROUP);
      preload_group  <= preload_group + group_t'(1);
    end
  end

  // HARD DECISION BANKS
  // Even slots live in bank 0 and odd slots in bank 1. A row write is one word
  // in each stripe.
  logic [1:0] bank_fill;
  logic [1:0] bank_preload;
  logic [1:0][BANK_ADDRESS_W-1:0] bank_address;
  logic [1:0][WRITE_BITS-1:0] bank_read_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_fill[bank] = fill_write && fill_slot[0] == bank[0];
    assign bank_preload[bank] = preload_active && preload_slot[0] == bank[0];
    assign bank_address[bank] = bank_fill[bank] ? {fill_slot[SLOT_W-1:1], fill_group}
                                                : {preload_slot[SLOT_W-1:1], preload_group};

    for (genvar stripe = 0; stripe < STRIPES; stripe++) begin : g_stripe
      cfec_ram_1p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(STRIPE_BITS)
      ) u_ram (
          .clk         (clk),
          .enable      (bank_fill[bank] || bank_preload[bank]),
          .write_enable(bank_fill[bank]),
          .address     (bank_address[bank]),
          .write_data  (fill_hard[stripe*STRIPE_BITS+:STRIPE_BITS]),
          .read_data   (bank_read_data[bank][stripe*STRIPE_BITS+:STRIPE_BITS])
      );
    end
  end

  // HOLD BUFFER
  // Half h keeps the last preloaded block of bank h, so a preload never meets
  // the drain of the block before it.
  logic hold_write;
  logic hold_bank;
  group_t hold_write_group;
  logic hold_read;
  logic [HOLD_ADDRESS_W-1:0] hold_read_address;
  logic [WRITE_BITS-1:0] hold_read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_write <= 1'b0;
    end else begin
      hold_write <= preload_active;
    end
  end

  always_ff @(posedge clk) begin
    if (preload_active) begin
      hold_bank <= preload_slot[0];
      hold_write_group <= preload_group;
    end
  end

  cfec_ram_1r1w #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH(WRITE_BITS)
  ) u_hold (
      .clk          (clk),
      .read_enable  (hold_read),
      .read_address (hold_read_address),
      .read_data    (hold_read_data),
      .write_enable (hold_write),
      .write_address({hold_bank, hold_write_group}),
      .write_data   (bank_read_data[hold_bank])
  );

  // DRAIN SEQUENCE
  // Group 0 is read in the clock of drain_start, the others follow one per
  // clock. Flip states are read a clock later, with the hold buffer data.
  logic   drain_active;
  slot_t  drain_slot;
  group_t drain_group;
  slot_t  read_slot;
  group_t read_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_slot   <= '0;
      drain_group  <= '0;
    end else if (control.drain_start) begin
      drain_active <= 1'b1;
      drain_slot   <= control.drain_slot;
      drain_group  <= group_t'(1);
    end else if (drain_active) begin
      drain_active <= drain_group != group_t'(LAST_GROUP);
      drain_group  <= drain_group + group_t'(1);
    end
  end

  assign hold_read = control.drain_start || drain_active;
  assign read_slot = control.drain_start ? control.drain_slot : drain_slot;
  assign read_group = control.drain_start ? '0 : drain_group;
  assign hold_read_address = {read_slot[0], read_group};

  logic [SLOTS-1:0] read_slots;
  logic [WRITES_PER_BLOCK-1:0] read_groups;
  logic [SLOTS-1:0][WRITES_PER_BLOCK-1:0] drain_select;
  logic flip_read;
  group_t flip_read_group;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_read_slot
    assign read_slots[slot] = hold_read && read_slot == slot_t'(slot);
  end

  for (genvar group = 0; group < WRITES_PER_BLOCK; group++) begin : g_read_group
    assign read_groups[group] = read_group == group_t'(group);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_select <= '0;
      flip_read <= 1'b0;
      flip_read_group <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        drain_select[slot] <= {WRITES_PER_BLOCK{read_slots[slot]}} & read_groups;
      end
      flip_read <= hold_read;
      flip_read_group <= read_group;
    end
  end

  // LOOKUP REQUESTS
  typedef struct packed {
    logic [BANKS-1:0] read;
    logic [2:0] tile;
    slot_t [BANKS-1:0] newer;
    slot_t [BANKS-1:0] older;
  } lookup_request_t;

  lookup_request_t [REQUEST_STAGES-1:0] request;
  lookup_request_t issued;

  assign issued.read  = issue.bank_read;
  assign issued.tile  = issue.tile;
  assign issued.newer = issue.bank_newer;
  assign issued.older = issue.bank_older;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= '0;
    end else if (issue.advance) begin
      request <= {request[REQUEST_STAGES-2:0], issued};
    end
  end

  // LOOKUP SELECTS
  // Slot selects stay zero for slots that no bank reads, so their muxes do not
  // toggle. All banks read the same tile, so a slot takes it from any bank
  // that names the slot.
  lookup_request_t                        selected;
  logic            [BANKS-1:0][SLOTS-1:0] newer_next;
  logic            [BANKS-1:0][SLOTS-1:0] older_next;
  logic            [SLOTS-1:0][BANKS-1:0] newer_banks;
  logic            [SLOTS-1:0][BANKS-1:0] older_banks;
  logic            [TILES-1:0]            tile_next;
  logic            [SLOTS-1:0][TILES-1:0] row_tile;
  logic            [SLOTS-1:0][TILES-1:0] column_tile;
  logic            [BANKS-1:0][SLOTS-1:0] newer_select;
  logic            [BANKS-1:0][SLOTS-1:0] older_select;
  logic            [BANKS-1:0]            rel_load;

  assign selected = request[REQUEST_STAGES-1];

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    assign tile_next[tile] = selected.tile == 3'(tile);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_select_bank
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_select_slot
      assign newer_next[bank][slot]  = selected.read[bank] && selected.newer[bank] == slot_t'(slot);
      assign older_next[bank][slot]  = selected.read[bank] && selected.older[bank] == slot_t'(slot);
      assign newer_banks[slot][bank] = newer_next[bank][slot];
      assign older_banks[slot][bank] = older_next[bank][slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_tile <= '0;
      column_tile <= '0;
      newer_select <= '0;
      older_select <= '0;
      rel_load <= '0;
    end else if (issue.advance) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        row_tile[slot] <= {TILES{|newer_banks[slot]}} & tile_next;
        column_tile[slot] <= {TILES{|older_banks[slot]}} & tile_next;
      end
      newer_select <= newer_next;
      older_select <= older_next;
      rel_load <= selected.read;
    end
  end

  // SLOTS
  // Flips come from the arbiter's registers and land at the end of an issue
  // slot, so the issue slot is the only late term of a flip-state update.
  logic flip_apply;
  logic [SLOTS-1:0][ENGINE_LANES-1:0][N-1:0] slot_row_marks;
  logic [SLOTS-1:0][ENGINE_LANES-1:0][N-1:0] slot_column_marks;
  logic [SLOTS-1:0][ROWS_PER_WRITE-1:0][N-1:0] slot_drain_flips;
  logic [SLOTS-1:0] fill_slots;

  assign flip_apply = issue.advance && rst_n;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign fill_slots[slot] = fill_write && fill_slot == slot_t'(slot);

    cfec_window_slot u_slot (
        .clk               (clk),
        .fill_write        (fill_slots[slot]),
        .fill_group        (fill_group),
        .fill_marks        (fill_marks),
        .row_tile          (row_tile[slot]),
        .column_tile       (column_tile[slot]),
        .row_marks         (slot_row_marks[slot]),
        .column_marks      (slot_column_marks[slot]),
        .flip_apply        (flip_apply),
        .flip_tile         (flips.tile),
        .row_flip_valid    (flips.row_flip_valid[slot]),
        .row_flip_row      (flips.row_flip_row[slot]),
        .row_flip_column   (flips.row_flip_column[slot]),
        .column_flip_valid (flips.column_flip_valid[slot]),
        .column_flip_row   (flips.column_flip_row[slot]),
        .column_flip_column(flips.column_flip_column[slot]),
        .drain_group       (drain_select[slot]),
        .drain_flips       (slot_drain_flips[slot])
    );
  end

  // CROSSBAR
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_row_marks;
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_column_marks;
  logic [ROWS_PER_WRITE-1:0][N-1:0] drain_flips;

  cfec_window_xbar u_xbar (
      .newer_select     (newer_select),
      .older_select     (older_select),
      .slot_row_marks   (slot_row_marks),
      .slot_column_marks(slot_column_marks),
      .bank_row_marks   (bank_row_marks),
      .bank_column_marks(bank_column_marks),
      .slot_drain_flips (slot_drain_flips),
      .drain_flips      (drain_flips)
  );

  // RELIABILITY OUTPUTS
  // A bank that did not read keeps its old marks, to save toggling.
  always_ff @(posedge clk) begin
    if (issue.advance) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (rel_load[bank]) begin
          rel.row_marks[bank] <= bank_row_marks[bank];
          rel.col_marks[bank] <= bank_column_marks[bank];
        end
      end
    end
  end

  // DRAIN OUTPUTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain.valid <= 1'b0;
      drain.row_group <= '0;
    end else begin
      drain.valid <= flip_read;
      drain.row_group <= 4'(flip_read_group);
    end
  end

  always_ff @(posedge clk) begin
    if (flip_read) begin
      drain.bits  <= hold_read_data ^ drain_flips;
      drain.flips <= drain_flips;
    end
  end

endmodule
