// Assertions bound into the window memory.
module cfec_window_checker
  import cfec_pkg::*;
#(
    localparam int GROUP_W = $clog2(WRITES_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,

    input logic  fill_valid,
    input slot_t control_fill_slot,
    input logic  drain_start,
    input slot_t drain_slot,

    input logic              advance,
    input logic  [BANKS-1:0] bank_read,
    input slot_t [BANKS-1:0] bank_newer,
    input slot_t [BANKS-1:0] bank_older,

    input logic  [FLIP_PORTS-1:0] flip_valid,
    input slot_t [FLIP_PORTS-1:0] flip_slot,
    input row_t  [FLIP_PORTS-1:0] flip_row,
    input row_t  [FLIP_PORTS-1:0] flip_column,

    input logic [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_valid,
    input row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_row,
    input row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_column,
    input logic [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_valid,
    input row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_row,
    input row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_column,
    input logic [      2:0]                    flip_tile,

    input logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] rel_row_marks,
    input logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] rel_col_marks,

    input logic       drain_valid,
    input logic [3:0] drain_row_group,

    input logic                fill_write,
    input slot_t               fill_slot,
    input logic  [GROUP_W-1:0] fill_group,
    input logic                shift,
    input logic                preload_active,
    input logic  [GROUP_W-1:0] preload_group,
    input logic  [        1:0] bank_fill,
    input logic  [        1:0] bank_preload,
    input logic                hold_write,
    input logic                hold_bank,
    input logic  [GROUP_W-1:0] hold_write_group,
    input logic                hold_read,
    input slot_t               read_slot,
    input logic  [GROUP_W-1:0] read_group,
    input logic                drain_active,
    input logic                flip_read,
    input logic  [GROUP_W-1:0] flip_read_group
);

  localparam int LAST_GROUP = WRITES_PER_BLOCK - 1;
  localparam int LANE_BITS = $clog2(ENGINE_LANES);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // CONTROLS
  a_controls_known :
  assert property (@(posedge clk) started && rst_n |-> !$isunknown(
      {fill_valid, drain_start, advance, flip_valid}
  ))
  else $error("window control input is unknown");

  // FLIP PORTS
  logic flip_bit_twice;
  logic flip_tiles_differ;
  logic flip_banks_meet;
  logic flip_into_fill;

  always_comb begin
    logic [2:0] first_tile;
    logic [2:0] tile;
    logic tile_seen;
    logic hit;
    int banks;
    flip_bit_twice = 1'b0;
    flip_tiles_differ = 1'b0;
    flip_banks_meet = 1'b0;
    flip_into_fill = 1'b0;
    first_tile = '0;
    tile = '0;
    tile_seen = 1'b0;
    hit = 1'b0;
    banks = 0;

    for (int port = 0; port < FLIP_PORTS; port++) begin
      if (flip_valid[port]) begin
        tile = 3'((port / COMMIT_BUDGET) % 2 == FLIP_ROW_PART ? flip_row[port] >> LANE_BITS
                                                              : flip_column[port] >> LANE_BITS);
        if (tile_seen && tile != first_tile) flip_tiles_differ = 1'b1;
        first_tile = tile;
        tile_seen  = 1'b1;
        if (fill_valid && flip_slot[port] == control_fill_slot) flip_into_fill = 1'b1;
        if (fill_write && flip_slot[port] == fill_slot) flip_into_fill = 1'b1;
        for (int other = port + 1; other < FLIP_PORTS; other++) begin
          if (flip_valid[other] && flip_slot[other] == flip_slot[port]
              && flip_row[other] == flip_row[port] && flip_column[other] == flip_column[port]) begin
            flip_bit_twice = 1'b1;
          end
        end
      end
    end

    // Each part of a slot takes the ports of one bank only
    for (int part = 0; part < 2; part++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        banks = 0;
        for (int bank = 0; bank < BANKS; bank++) begin
          hit = 1'b0;
          for (int index = 0; index < COMMIT_BUDGET; index++) begin
            if (flip_valid[flip_port(
                    bank, part, index
                )] && flip_slot[flip_port(
                    bank, part, index
                )] == slot_t'(slot)) begin
              hit = 1'b1;
            end
          end
          if (hit) banks++;
        end
        if (banks > 1) flip_banks_meet = 1'b1;
      end
    end
  end

  a_flip_bit_once :
  assert property (@(posedge clk) started && rst_n |-> !flip_bit_twice)
  else $error("two flip ports hit one bit in one clock");

  a_flip_one_tile :
  assert property (@(posedge clk) started && rst_n |-> !flip_tiles_differ)
  else $error("flips of one clock come from different tiles");

  a_flip_one_bank_per_slot :
  assert property (@(posedge clk) started && rst_n |-> !flip_banks_meet)
  else $error("flips of two banks hit one part of one slot");

  a_flip_not_filling :
  assert property (@(posedge clk) started && rst_n |-> !flip_into_fill)
  else $error("flip into the slot being filled");

  // SLOT VIEW
  // The flip planes take the registered flips merged by slot, and the checks
  // above read the ports. In an issue slot both must hold the same flips.
  logic slot_view_differs;

  always_comb begin
    slot_view_differs = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        logic row_valid;
        logic column_valid;
        row_t [1:0] row_flip;
        row_t [1:0] column_flip;
        row_valid = 1'b0;
        column_valid = 1'b0;
        row_flip = '0;
        column_flip = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          int row_port;
          int column_port;
          row_port = flip_port(bank, FLIP_ROW_PART, index);
          column_port = flip_port(bank, FLIP_COLUMN_PART, index);
          if (flip_valid[row_port] && flip_slot[row_port] == slot_t'(slot)) begin
            row_valid = 1'b1;
            row_flip  = {flip_row[row_port], flip_column[row_port]};
          end
          if (flip_valid[column_port] && flip_slot[column_port] == slot_t'(slot)) begin
            column_valid = 1'b1;
            column_flip  = {flip_row[column_port], flip_column[column_port]};
          end
        end
        if (row_flip_valid[slot][index] != row_valid || column_flip_valid[slot][index] != column_valid
            || row_valid && (row_flip != {row_flip_row[slot][index], row_flip_column[slot][index]}
            || 3'(row_flip_row[slot][index] >> LANE_BITS) != flip_tile)
            || column_valid && (column_flip
            != {column_flip_row[slot][index], column_flip_column[slot][index]}
            || 3'(column_flip_column[slot][index] >> LANE_BITS) != flip_tile)) begin
          slot_view_differs = 1'b1;
        end
      end
    end
  end

  a_slot_view_matches_ports :
  assert property (@(posedge clk) started && rst_n && advance |-> !slot_view_differs)
  else $error("flips merged by slot differ from the flip ports");

  // LOOKUP ROLES
  logic roles_clash;

  always_comb begin
    roles_clash = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_read[bank] && bank_newer[bank] == bank_older[bank]) roles_clash = 1'b1;
      for (int other = bank + 1; other < BANKS; other++) begin
        if (bank_read[bank] && bank_read[other]
            && (bank_newer[bank] == bank_newer[other] || bank_older[bank] == bank_older[other])) begin
          roles_clash = 1'b1;
        end
      end
    end
  end

  a_roles_distinct :
  assert property (@(posedge clk) started && rst_n && advance |-> !roles_clash)
  else $error("two reading banks share a newer or an older slot");

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) started && !advance |=> $stable(
      rel_row_marks
  ) && $stable(
      rel_col_marks
  ))
  else $error("reliability marks moved without an advance");

  // HARD DECISION BANKS
  a_bank_one_access :
  assert property (@(posedge clk) started && rst_n |-> (bank_fill & bank_preload) == '0)
  else $error("fill and preload meet in one bank");

  a_preload_not_restarted :
  assert property (@(posedge clk) started && rst_n && shift |->
      !preload_active || preload_group == GROUP_W'(LAST_GROUP))
  else $error("a shift came before the preload of the last drain block ended");

  // HOLD BUFFER
  // Each half remembers which slot it holds and which groups have arrived. A
  // drain that reads a group not yet written, or one already replaced by the
  // next preload of that half, fails here.
  slot_t [1:0] held_slot;
  logic [1:0][WRITES_PER_BLOCK-1:0] held_groups;
  slot_t leaving_slot;

  assign leaving_slot = control_fill_slot + slot_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_groups <= '0;
    end else begin
      if (hold_write) begin
        held_groups[hold_bank][hold_write_group] <= 1'b1;
      end
      if (shift) begin
        held_slot[leaving_slot[0]]   <= leaving_slot;
        held_groups[leaving_slot[0]] <= '0;
      end
    end
  end

  a_drain_hold_loaded :
  assert property (@(posedge clk) started && rst_n && hold_read |->
      held_slot[read_slot[0]] == read_slot && held_groups[read_slot[0]][read_group])
  else
    $error(
        "drain of slot %0d group %0d reads a hold entry that is not loaded", read_slot, read_group
    );

  // DRAIN
  a_drain_not_restarted :
  assert property (@(posedge clk) started && rst_n && drain_start |-> !drain_active)
  else $error("drain_start while a drain is running");

  a_drain_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && drain_valid && drain_row_group != 4'(LAST_GROUP) |=>
      drain_valid && drain_row_group == $past(
      drain_row_group
  ) + 4'(1))
  else $error("drain row groups out of order");

  a_drain_starts_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !drain_valid |=> !drain_valid || drain_row_group == '0)
  else $error("drain did not start with row group 0");

  // FILL BEHIND DRAIN
  // Flip states of a group are read by the drain in the clock of flip_read. A
  // fill of that slot may clear a group in the clock it is read or later.
  logic drain_busy;
  slot_t busy_slot;
  logic [GROUP_W:0] unread_from;
  logic busy_now;
  slot_t busy_slot_now;
  logic [GROUP_W:0] first_unread;

  assign busy_now = drain_start || drain_busy;
  assign busy_slot_now = drain_start ? drain_slot : busy_slot;
  assign first_unread = drain_start ? '0
                      : flip_read ? {1'b0, flip_read_group} + (GROUP_W + 1)'(1)
                      : unread_from;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_busy  <= 1'b0;
      busy_slot   <= '0;
      unread_from <= '0;
    end else if (drain_start) begin
      drain_busy  <= 1'b1;
      busy_slot   <= drain_slot;
      unread_from <= '0;
    end else if (flip_read) begin
      drain_busy  <= flip_read_group != GROUP_W'(LAST_GROUP);
      unread_from <= first_unread;
    end
  end

  a_fill_behind_drain :
  assert property (@(posedge clk) started && rst_n && busy_now && fill_write
      && fill_slot == busy_slot_now |-> {1'b0, fill_group} < first_unread)
  else $error("fill of slot %0d group %0d overtakes its drain", fill_slot, fill_group);

endmodule

bind cfec_window cfec_window_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .fill_valid        (fill.valid),
    .control_fill_slot (control.fill_slot),
    .drain_start       (control.drain_start),
    .drain_slot        (control.drain_slot),
    .advance           (issue.advance),
    .bank_read         (issue.bank_read),
    .bank_newer        (issue.bank_newer),
    .bank_older        (issue.bank_older),
    .flip_valid        (flips.valid),
    .flip_slot         (flips.slot),
    .flip_row          (flips.row),
    .flip_column       (flips.column),
    .row_flip_valid    (flips.row_flip_valid),
    .row_flip_row      (flips.row_flip_row),
    .row_flip_column   (flips.row_flip_column),
    .column_flip_valid (flips.column_flip_valid),
    .column_flip_row   (flips.column_flip_row),
    .column_flip_column(flips.column_flip_column),
    .flip_tile         (flips.tile),
    .rel_row_marks     (rel.row_marks),
    .rel_col_marks     (rel.col_marks),
    .drain_valid       (drain.valid),
    .drain_row_group   (drain.row_group),
    .fill_write        (fill_write),
    .fill_slot         (fill_slot),
    .fill_group        (fill_group),
    .shift             (u_drain.shift),
    .preload_active    (u_drain.preload_active),
    .preload_group     (u_drain.preload_group),
    .bank_fill         (bank_fill),
    .bank_preload      (u_drain.bank_preload),
    .hold_write        (hold_write),
    .hold_bank         (u_drain.hold_bank),
    .hold_write_group  (u_drain.hold_write_group),
    .hold_read         (hold_read),
    .read_slot         (u_drain.read_slot),
    .read_group        (u_drain.read_group),
    .drain_active      (u_drain.drain_active),
    .flip_read         (u_drain.flip_read),
    .flip_read_group   (u_drain.flip_read_group)
);
