// Preload, hold buffer control and drain sequence of the leaving window block.
module cfec_window_drain
  import cfec_pkg::*;
#(
    localparam int GROUP_W = $clog2(WRITES_PER_BLOCK),
    localparam int BANK_ADDRESS_W = $clog2(SLOTS / 2 * WRITES_PER_BLOCK),
    localparam int HOLD_ADDRESS_W = $clog2(2 * WRITES_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,

    input logic        advance,
    input logic  [3:0] slot_index,
    input slot_t       control_fill_slot,
    input logic        drain_start,
    input slot_t       start_slot,

    input logic                fill_write,
    input slot_t               fill_slot,
    input logic  [GROUP_W-1:0] fill_group,

    output logic [1:0]                     bank_enable,
    output logic [1:0]                     bank_fill,
    output logic [1:0][BANK_ADDRESS_W-1:0] bank_address,
    input  logic [1:0][    WRITE_BITS-1:0] bank_read_data,

    output logic                      hold_write,
    output logic [HOLD_ADDRESS_W-1:0] hold_write_address,
    output logic [    WRITE_BITS-1:0] hold_write_data,
    output logic                      hold_read,
    output logic [HOLD_ADDRESS_W-1:0] hold_read_address,
    input  logic [    WRITE_BITS-1:0] hold_read_data,

    output logic [         SLOTS-1:0][WRITES_PER_BLOCK-1:0] drain_select,  // one-hot group per slot
    input  logic [ROWS_PER_WRITE-1:0][               N-1:0] slot_flips,

    output logic                             drain_valid,
    output logic [               3:0]        drain_row_group,
    output logic [ROWS_PER_WRITE-1:0][N-1:0] drain_bits,
    output logic [ROWS_PER_WRITE-1:0][N-1:0] drain_flips
);

  localparam int LAST_GROUP = WRITES_PER_BLOCK - 1;

  typedef logic [GROUP_W-1:0] group_t;

  // PRELOAD OF THE DRAIN BLOCK
  // The hard decisions of the leaving block are copied out of its bank right
  // after the shift, while the fill uses the other bank. The next block goes
  // into the same slot, and its fill can meet the drain in that bank. Slot 0
  // marks the shift, so a forced shift without a write starts it too.
  logic   shift;
  logic   preload_active;
  slot_t  preload_slot;
  group_t preload_group;

  assign shift = advance && slot_index == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preload_active <= 1'b0;
      preload_slot   <= '0;
      preload_group  <= '0;
    end else if (shift) begin
      preload_active <= 1'b1;
      preload_slot   <= control_fill_slot + slot_t'(1);
      preload_group  <= '0;
    end else if (preload_active) begin
      preload_active <= preload_group != group_t'(LAST_GROUP);
      preload_group  <= preload_group + group_t'(1);
    end
  end

  // BANK SELECTS
  // Even slots live in bank 0 and odd slots in bank 1.
  logic [1:0] bank_preload;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_fill[bank] = fill_write && fill_slot[0] == bank[0];
    assign bank_preload[bank] = preload_active && preload_slot[0] == bank[0];
    assign bank_enable[bank] = bank_fill[bank] || bank_preload[bank];
    assign bank_address[bank] = bank_fill[bank] ? {fill_slot[SLOT_W-1:1], fill_group}
                                                : {preload_slot[SLOT_W-1:1], preload_group};
  end

  // HOLD BUFFER WRITES
  // Half h keeps the last preloaded block of bank h, so a preload never meets
  // the drain of the block before it.
  logic   hold_bank;
  group_t hold_write_group;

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

  assign hold_write_address = {hold_bank, hold_write_group};
  assign hold_write_data = bank_read_data[hold_bank];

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
    end else if (drain_start) begin
      drain_active <= 1'b1;
      drain_slot   <= start_slot;
      drain_group  <= group_t'(1);
    end else if (drain_active) begin
      drain_active <= drain_group != group_t'(LAST_GROUP);
      drain_group  <= drain_group + group_t'(1);
    end
  end

  assign hold_read = drain_start || drain_active;
  assign read_slot = drain_start ? start_slot : drain_slot;
  assign read_group = drain_start ? '0 : drain_group;
  assign hold_read_address = {read_slot[0], read_group};

  // FLIP STATE SELECTS
  logic [SLOTS-1:0] read_slots;
  logic [WRITES_PER_BLOCK-1:0] read_groups;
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

  // DRAIN OUTPUTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      drain_row_group <= '0;
    end else begin
      drain_valid <= flip_read;
      drain_row_group <= 4'(flip_read_group);
    end
  end

  always_ff @(posedge clk) begin
    if (flip_read) begin
      drain_bits  <= hold_read_data ^ slot_flips;
      drain_flips <= slot_flips;
    end
  end

endmodule
