// Reliability lookups of the window, slot and tile selects and the marks registers.
module cfec_window_lookup
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              advance,
    input logic  [      2:0] tile,
    input logic  [BANKS-1:0] bank_read,
    input slot_t [BANKS-1:0] bank_newer,
    input slot_t [BANKS-1:0] bank_older,

    output logic [SLOTS-1:0][TILES-1:0] row_tile,      // one-hot, zero when unused
    output logic [SLOTS-1:0][TILES-1:0] column_tile,   // one-hot, zero when unused
    output logic [BANKS-1:0][SLOTS-1:0] newer_select,
    output logic [BANKS-1:0][SLOTS-1:0] older_select,
    output logic                        flip_apply,

    input  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_row_marks,
    input  logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] bank_column_marks,
    output logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] row_marks,
    output logic [BANKS-1:0][ENGINE_LANES-1:0][N-1:0] col_marks
);

  // Marks of a read at slot t reach the banks during slot t+7. The request
  // waits REQUEST_STAGES advances, and the selects and the output registers
  // take one advance each.
  localparam int LOOKUP_DELAY = 7;
  localparam int REQUEST_STAGES = LOOKUP_DELAY - 2;

  // LOOKUP REQUESTS
  typedef struct packed {
    logic [BANKS-1:0] read;
    logic [2:0] tile;
    slot_t [BANKS-1:0] newer;
    slot_t [BANKS-1:0] older;
  } lookup_request_t;

  lookup_request_t [REQUEST_STAGES-1:0] request;
  lookup_request_t issued;

  assign issued.read  = bank_read;
  assign issued.tile  = tile;
  assign issued.newer = bank_newer;
  assign issued.older = bank_older;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= '0;
    end else if (advance) begin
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
  logic            [BANKS-1:0]            rel_load;

  assign selected = request[REQUEST_STAGES-1];

  for (genvar index = 0; index < TILES; index++) begin : g_tile
    assign tile_next[index] = selected.tile == 3'(index);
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
    end else if (advance) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        row_tile[slot] <= {TILES{|newer_banks[slot]}} & tile_next;
        column_tile[slot] <= {TILES{|older_banks[slot]}} & tile_next;
      end
      newer_select <= newer_next;
      older_select <= older_next;
      rel_load <= selected.read;
    end
  end

  // FLIP APPLY
  // Flips come from the arbiter's registers and land at the end of an issue
  // slot, so the issue slot is the only late term of a flip-state update.
  assign flip_apply = advance && rst_n;

  // RELIABILITY OUTPUTS
  // A bank that did not read keeps its old marks, to save toggling.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (rel_load[bank]) begin
          row_marks[bank] <= bank_row_marks[bank];
          col_marks[bank] <= bank_column_marks[bank];
        end
      end
    end
  end

endmodule
