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
  localparam int STRIPES = 4;  // RAMs per bank, one word of each per row write
  localparam int STRIPE_BITS = WRITE_BITS / STRIPES;
  localparam int BANK_DEPTH = SLOTS / 2 * WRITES_PER_BLOCK;
  localparam int BANK_ADDRESS_W = $clog2(BANK_DEPTH);
  localparam int HOLD_DEPTH = 2 * WRITES_PER_BLOCK;
  localparam int HOLD_ADDRESS_W = $clog2(HOLD_DEPTH);

  // FILL STAGE
  logic                              fill_write;
  slot_t                             fill_slot;
  logic  [       GROUP_W-1:0]        fill_group;
  logic  [    WRITE_BITS-1:0]        fill_hard;
  logic  [ROWS_PER_WRITE-1:0][N-1:0] fill_marks;
  logic  [         SLOTS-1:0]        fill_slots;

  cfec_window_fill u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid        (fill.valid),
      .rows         (fill.rows),
      .write_group  (fill.write_index[GROUP_W-1:0]),
      .rel_threshold(fill.rel_threshold),
      .slot         (control.fill_slot),
      .fill_write   (fill_write),
      .fill_slot    (fill_slot),
      .fill_group   (fill_group),
      .fill_hard    (fill_hard),
      .fill_marks   (fill_marks),
      .slot_write   (fill_slots)
  );

  // PRELOAD AND DRAIN
  logic [1:0] bank_enable;
  logic [1:0] bank_fill;
  logic [1:0][BANK_ADDRESS_W-1:0] bank_address;
  logic [1:0][WRITE_BITS-1:0] bank_read_data;
  logic hold_write;
  logic [HOLD_ADDRESS_W-1:0] hold_write_address;
  logic [WRITE_BITS-1:0] hold_write_data;
  logic hold_read;
  logic [HOLD_ADDRESS_W-1:0] hold_read_address;
  logic [WRITE_BITS-1:0] hold_read_data;
  logic [SLOTS-1:0][WRITES_PER_BLOCK-1:0] drain_select;
  logic [ROWS_PER_WRITE-1:0][N-1:0] drain_flips;

  cfec_window_drain u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .advance           (issue.advance),
      .slot_index        (issue.slot_index),
      .control_fill_slot (control.fill_slot),
      .drain_start       (control.drain_start),
      .start_slot        (control.drain_slot),
      .fill_write        (fill_write),
      .fill_slot         (fill_slot),
      .fill_group        (fill_group),
      .bank_enable       (bank_enable),
      .bank_fill         (bank_fill),
      .bank_address      (bank_address),
      .bank_read_data    (bank_read_data),
      .hold_write        (hold_write),
      .hold_write_address(hold_write_address),
      .hold_write_data   (hold_write_data),
      .hold_read         (hold_read),
      .hold_read_address (hold_read_address),
      .hold_read_data    (hold_read_data),
      .drain_select      (drain_select),
      .slot_flips        (drain_flips),
      .drain_valid       (drain.valid),
      .drain_row_group   (drain.row_group),
      .drain_bits        (drain.bits),
      .drain_flips       (drain.flips)
  );

  // HARD DECISION BANKS
  // Even slots live in bank 0 and odd slots in bank 1. A row write is one word
  // in each stripe.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar stripe = 0; stripe < STRIPES; stripe++) begin : g_stripe
      cfec_ram_1p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(STRIPE_BITS)
      ) u_ram (
          .clk         (clk),
          .enable      (bank_enable[bank]),
          .write_enable(bank_fill[bank]),
          .address     (bank_address[bank]),
          .write_data  (fill_hard[stripe*STRIPE_BITS+:STRIPE_BITS]),
          .read_data   (bank_read_data[bank][stripe*STRIPE_BITS+:STRIPE_BITS])
      );
    end
  end

  // HOLD BUFFER
  cfec_ram_1r1w #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH(WRITE_BITS)
  ) u_hold (
      .clk          (clk),
      .read_enable  (hold_read),
      .read_address (hold_read_address),
      .read_data    (hold_read_data),
      .write_enable (hold_write),
      .write_address(hold_write_address),
      .write_data   (hold_write_data)
  );

  // LOOKUPS AND MARKS
  logic [SLOTS-1:0][TILES-1:0] row_tile;
  logic [SLOTS-1:0][TILES-1:0] column_tile;
  logic [BANKS-1:0][SLOTS-1:0] newer_select;
  logic [BANKS-1:0][SLOTS-1:0] older_select;
  logic flip_apply;
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_row_marks;
  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_column_marks;

  cfec_window_lookup u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .advance          (issue.advance),
      .tile             (issue.tile),
      .bank_read        (issue.bank_read),
      .bank_newer       (issue.bank_newer),
      .bank_older       (issue.bank_older),
      .row_tile         (row_tile),
      .column_tile      (column_tile),
      .newer_select     (newer_select),
      .older_select     (older_select),
      .flip_apply       (flip_apply),
      .bank_row_marks   (bank_row_marks),
      .bank_column_marks(bank_column_marks),
      .row_marks        (rel.row_marks),
      .col_marks        (rel.col_marks)
  );

  // SLOTS
  logic [SLOTS-1:0][  ENGINE_LANES-1:0][N-1:0] slot_row_marks;
  logic [SLOTS-1:0][  ENGINE_LANES-1:0][N-1:0] slot_column_marks;
  logic [SLOTS-1:0][ROWS_PER_WRITE-1:0][N-1:0] slot_drain_flips;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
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

endmodule
