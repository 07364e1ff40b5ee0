// Select stage of the commit arbiter: grants, commit ports and the registered commit.
module cfec_arbiter_select_stage
  import cfec_pkg::*;
#(
    localparam int COUNT_W  = $clog2(COMMIT_BUDGET + 1),
    localparam int MATRIX_W = ENGINE_LANES * ENGINE_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Select stage registers
    input arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0]                   selecting,
    input store_t                                                          select_base,
    input logic            [      2:0]                                     select_tile,
    input logic            [      3:0]                                     select_slot_index,
    input logic            [BANKS-1:0][ENGINE_LANES-1:0]                   select_admitted,
    input logic            [BANKS-1:0][ENGINE_LANES-1:0]                   select_far_stale,
    input logic            [BANKS-1:0][    MATRIX_W-1:0]                   select_row_hits,
    input logic            [BANKS-1:0][    MATRIX_W-1:0]                   select_column_hits,
    input logic            [BANKS-2:0][ENGINE_LANES-1:0][ENGINE_LANES-1:0] select_conflicts,
    input logic            [BANKS-1:0][ENGINE_LANES-1:0][     COUNT_W-1:0] select_row_before,
    input logic            [BANKS-1:0][ENGINE_LANES-1:0][     COUNT_W-1:0] select_column_before,

    output logic [BANKS-1:0][ENGINE_LANES-1:0] committed,

    cfec_flip_if.arbiter flips,

    // Store updates
    output logic   [     BANKS-1:0][ENGINE_LANES-1:0] own_valid,
    output synd_t  [     BANKS-1:0][ENGINE_LANES-1:0] own_syndrome,
    output store_t [     BANKS-1:0]                   own_store,
    output logic   [           2:0]                   own_tile,
    output logic   [FLIP_PORTS-1:0]                   cross_valid,
    output store_t [FLIP_PORTS-1:0]                   cross_store,
    output row_t   [FLIP_PORTS-1:0]                   cross_entry,
    output synd_t  [FLIP_PORTS-1:0]                   cross_syndrome,
    output logic                                      w0_flip,
    output slot_t                                     w0_slot,

    output logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes
);

  localparam int PARTS = 2;

  typedef arbiter_decode_t [BANKS-1:0][ENGINE_LANES-1:0] decode_array_t;
  typedef logic [BANKS-1:0][ENGINE_LANES-1:0] lane_mask_t;

  // A shift lies between reads one slot apart
  logic select_near_shift;

  assign select_near_shift = select_slot_index == '0;

  // GRANTS
  lane_mask_t near_row_sources;
  lane_mask_t near_column_sources;
  lane_mask_t near_stale;
  lane_mask_t late_stale;
  lane_mask_t left;  // after rules 1 to 3
  lane_mask_t granted;  // after rule 4

  cfec_arbiter_stale_route #(
      .WIDTH(ENGINE_LANES)
  ) u_near_sources (
      .after_shift   (select_near_shift),
      .row_updates   (committed),
      .column_updates(committed[BANKS-1:1]),
      .row_stale     (near_row_sources),
      .column_stale  (near_column_sources)
  );

  cfec_arbiter_stale_lanes u_near_stale (
      .row_sources   (near_row_sources),
      .column_sources(near_column_sources),
      .row_hits      (select_row_hits),
      .column_hits   (select_column_hits),
      .stale         (near_stale)
  );

  assign late_stale = select_far_stale | near_stale;

  assign left = select_admitted & ~late_stale;

  // Same-slot rule against the decodes of the bank below left by rules 1 to 3
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_grant_bank
    for (genvar upper = 0; upper < ENGINE_LANES; upper++) begin : g_grant_lane
      if (bank == 0) begin : g_bottom
        assign granted[bank][upper] = left[bank][upper];
      end else begin : g_above
        logic [ENGINE_LANES-1:0] conflicts;

        for (genvar lower = 0; lower < ENGINE_LANES; lower++) begin : g_lower
          assign conflicts[lower] = select_conflicts[bank-1][lower][upper];
        end

        assign granted[bank][upper] = left[bank][upper] && !(|(left[bank-1] & conflicts));
      end
    end
  end

  // COMMIT PORTS
  // Flips and crossing updates are decoded to ports in the select stage, so
  // that the window and the store take them from registers. Ports follow the
  // admitted lanes, and only the valid bits wait for the same-slot rule.
  logic  [FLIP_PORTS-1:0] port_valid;
  row_t  [FLIP_PORTS-1:0] port_row;
  row_t  [FLIP_PORTS-1:0] port_column;
  logic  [FLIP_PORTS-1:0] port_cross_valid;
  row_t  [FLIP_PORTS-1:0] port_cross_entry;
  synd_t [FLIP_PORTS-1:0] port_cross_syndrome;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_port_bank
    logic [ENGINE_LANES-1:0][1:0] flip_valid;
    logic [ENGINE_LANES-1:0][1:0] flip_row_part;
    row_t [ENGINE_LANES-1:0][1:0] flip_offset;

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      for (genvar index = 0; index < 2; index++) begin : g_flip
        assign flip_valid[lane][index] = selecting[bank][lane].flip[index].valid;
        assign flip_row_part[lane][index] = selecting[bank][lane].flip[index].row_part;
        assign flip_offset[lane][index] = selecting[bank][lane].flip[index].offset;
      end
    end

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int FIRST = flip_port(bank, part, 0);
      localparam logic ROW_PART = part == FLIP_ROW_PART;

      cfec_arbiter_commit_ports #(
          .BANK(bank),
          .PART(part)
      ) u_ports (
          .admitted      (select_admitted[bank]),
          .applying      (granted[bank]),
          .flip_valid    (flip_valid),
          .flip_row_part (flip_row_part),
          .flip_offset   (flip_offset),
          .first_port    (ROW_PART ? select_row_before[bank] : select_column_before[bank]),
          .tile          (select_tile),
          .port_valid    (port_valid[FIRST+:COMMIT_BUDGET]),
          .port_row      (port_row[FIRST+:COMMIT_BUDGET]),
          .port_column   (port_column[FIRST+:COMMIT_BUDGET]),
          .cross_valid   (port_cross_valid[FIRST+:COMMIT_BUDGET]),
          .cross_entry   (port_cross_entry[FIRST+:COMMIT_BUDGET]),
          .cross_syndrome(port_cross_syndrome[FIRST+:COMMIT_BUDGET])
      );
    end
  end

  // FLIPS BY SLOT
  // A window slot is the newer block of at most one bank and the older block
  // of at most one bank, so each of its flip inputs takes one port of one bank.
  logic [SLOTS-1:0][BANKS-1:0] newer_banks;
  logic [SLOTS-1:0][BANKS-1:0] older_banks;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_row;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] row_flip_column;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_row;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] column_flip_column;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        newer_banks[slot][bank] = slot_t'(int'(select_base) + bank) == slot_t'(slot);
        older_banks[slot][bank] = slot_t'(int'(select_base) + bank + SLOTS - 1) == slot_t'(slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < COMMIT_BUDGET; index++) begin
        row_flip_valid[slot][index] = 1'b0;
        row_flip_row[slot][index] = '0;
        row_flip_column[slot][index] = '0;
        column_flip_valid[slot][index] = 1'b0;
        column_flip_row[slot][index] = '0;
        column_flip_column[slot][index] = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          int row_port;
          int column_port;
          row_port = flip_port(bank, FLIP_ROW_PART, index);
          column_port = flip_port(bank, FLIP_COLUMN_PART, index);
          if (newer_banks[slot][bank]) begin
            row_flip_valid[slot][index] |= port_valid[row_port];
            row_flip_row[slot][index] |= port_row[row_port];
            row_flip_column[slot][index] |= port_column[row_port];
          end
          if (older_banks[slot][bank]) begin
            column_flip_valid[slot][index] |= port_valid[column_port];
            column_flip_row[slot][index] |= port_row[column_port];
            column_flip_column[slot][index] |= port_column[column_port];
          end
        end
      end
    end
  end

  // COMMIT REGISTER
  // The commit of slot t+11 is applied in the clock of the next issue slot,
  // never in an idle clock, so that the touched flags and zero flags count
  // slots alone. Store reads and touched lookups in that clock include it.
  store_t commit_base;
  logic [2:0] commit_tile;
  decode_array_t commit_decodes;
  logic [FLIP_PORTS-1:0] pending_flips;
  logic [FLIP_PORTS-1:0] pending_crosses;
  row_t [FLIP_PORTS-1:0] pending_rows;
  row_t [FLIP_PORTS-1:0] pending_columns;
  row_t [FLIP_PORTS-1:0] pending_entries;
  synd_t [FLIP_PORTS-1:0] pending_syndromes;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_row_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_row_rows;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_row_columns;
  logic [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_column_valid;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_column_rows;
  row_t [SLOTS-1:0][COMMIT_BUDGET-1:0] slot_column_columns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
      pending_flips <= '0;
      pending_crosses <= '0;
      slot_row_valid <= '0;
      slot_column_valid <= '0;
    end else if (advance) begin
      committed <= granted;
      pending_flips <= port_valid;
      pending_crosses <= port_cross_valid;
      slot_row_valid <= row_flip_valid;
      slot_column_valid <= column_flip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      commit_base <= select_base;
      commit_tile <= select_tile;
      commit_decodes <= selecting;
      pending_rows <= port_row;
      pending_columns <= port_column;
      pending_entries <= port_cross_entry;
      pending_syndromes <= port_cross_syndrome;
      slot_row_rows <= row_flip_row;
      slot_row_columns <= row_flip_column;
      slot_column_rows <= column_flip_row;
      slot_column_columns <= column_flip_column;
    end
  end

  // ISSUED PORTS
  // The issue slot gates only the valid bits of the ports, so that the advance
  // input stays off the flip count. The window gates the flips by slot itself.
  assign flips.valid = advance ? pending_flips : '0;
  assign flips.row = pending_rows;
  assign flips.column = pending_columns;
  assign flips.row_flip_valid = slot_row_valid;
  assign flips.row_flip_row = slot_row_rows;
  assign flips.row_flip_column = slot_row_columns;
  assign flips.column_flip_valid = slot_column_valid;
  assign flips.column_flip_row = slot_column_rows;
  assign flips.column_flip_column = slot_column_columns;
  assign flips.tile = commit_tile;
  assign cross_valid = advance ? pending_crosses : '0;
  assign cross_entry = pending_entries;
  assign cross_syndrome = pending_syndromes;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_store_bank
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int FIRST = flip_port(bank, part, 0);
      localparam logic ROW_PART = part == FLIP_ROW_PART;

      store_t cross_bank_store;
      slot_t  flip_slot;

      assign cross_bank_store = ROW_PART ? store_t'(int'(commit_base) + bank + 1)
          : store_t'(int'(commit_base) + bank + STORES - 1);
      assign flip_slot = ROW_PART ? slot_t'(int'(commit_base) + bank)
          : slot_t'(int'(commit_base) + bank + SLOTS - 1);

      for (genvar index = 0; index < COMMIT_BUDGET; index++) begin : g_port
        assign cross_store[FIRST+index] = cross_bank_store;
        assign flips.slot[FIRST+index]  = flip_slot;
      end
    end
  end

  logic [ENGINE_LANES-1:0] w0_lanes;  // bank 0 lanes with a column-part flip

  always_comb begin
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      w0_lanes[lane] = 1'b0;
      for (int index = 0; index < 2; index++) begin
        w0_lanes[lane] |= commit_decodes[0][lane].flip[index].valid
            && !commit_decodes[0][lane].flip[index].row_part;
      end
    end
  end

  assign own_tile  = commit_tile;
  assign own_valid = advance ? committed : '0;
  assign w0_slot   = slot_t'(int'(commit_base) + SLOTS - 1);
  assign w0_flip   = advance && |(committed[0] & w0_lanes);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      own_store[bank] = store_t'(int'(commit_base) + bank);
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        own_syndrome[bank][lane] = commit_decodes[bank][lane].syndrome;
      end
    end
  end

  // ACTIVITY
  logic [$clog2(FLIP_PORTS+1)-1:0] flip_count;

  cfec_arbiter_popcount #(
      .COUNT(FLIP_PORTS)
  ) u_flip_count (
      .bits (pending_flips),
      .total(flip_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_writes <= '0;
    end else begin
      flip_writes <= advance ? flip_count : '0;
    end
  end

endmodule
