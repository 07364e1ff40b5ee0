// Reliability marks and flip states of one window slot.
module cfec_window_slot
  import cfec_pkg::*;
#(
    localparam int GROUP_W = $clog2(WRITES_PER_BLOCK)
) (
    input logic clk,

    input logic                             fill_write,
    input logic [       GROUP_W-1:0]        fill_group,
    input logic [ROWS_PER_WRITE-1:0][N-1:0] fill_marks,

    input  logic [       TILES-1:0]        row_tile,     // one-hot, zero when unused
    input  logic [       TILES-1:0]        column_tile,  // one-hot, zero when unused
    output logic [ENGINE_LANES-1:0][N-1:0] row_marks,
    output logic [ENGINE_LANES-1:0][N-1:0] column_marks,

    input logic [        TILES-1:0] flip_tile,
    input logic [COMMIT_BUDGET-1:0] row_flip_valid,
    input row_t [COMMIT_BUDGET-1:0] row_flip_row,
    input row_t [COMMIT_BUDGET-1:0] row_flip_column,
    input logic [COMMIT_BUDGET-1:0] column_flip_valid,
    input row_t [COMMIT_BUDGET-1:0] column_flip_row,
    input row_t [COMMIT_BUDGET-1:0] column_flip_column,

    input  logic [WRITES_PER_BLOCK-1:0]        drain_group,  // one-hot, zero when idle
    output logic [  ROWS_PER_WRITE-1:0][N-1:0] drain_flips
);

  localparam int LANE_BITS = $clog2(ENGINE_LANES);
  localparam int LANE_LAST = ENGINE_LANES - 1;
  localparam int OFFSET_BITS = $clog2(ROWS_PER_WRITE);
  localparam row_t LANE_MASK = row_t'(LANE_LAST);

  logic [N-1:0] marks[N];
  logic [N-1:0] flips[N];

  // ROW-PART FLIPS BY LANE
  // A row-part flip hits row tile*ENGINE_LANES + lane of the flip tile, so the
  // ports are first merged per lane and then spread over the rows of that tile.
  logic [ENGINE_LANES-1:0][N-1:0] row_lane_toggles;

  always_comb begin
    row_lane_toggles = '0;
    for (int port = 0; port < COMMIT_BUDGET; port++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        if (row_flip_valid[port] && (row_flip_row[port] & LANE_MASK) == row_t'(lane)) begin
          row_lane_toggles[lane] |= N'(1) << row_flip_column[port];
        end
      end
    end
  end

  // COLUMN-PART FLIPS BY ROW
  logic [N-1:0][ENGINE_LANES-1:0] column_lane_toggles;
  logic [N-1:0] tile_columns;

  always_comb begin
    column_lane_toggles = '0;
    for (int port = 0; port < COMMIT_BUDGET; port++) begin
      for (int row = 0; row < N; row++) begin
        if (column_flip_valid[port] && column_flip_row[port] == row_t'(row)) begin
          column_lane_toggles[row] |= ENGINE_LANES'(1) << (column_flip_column[port] & LANE_MASK);
        end
      end
    end
  end

  always_comb begin
    for (int tile = 0; tile < TILES; tile++) begin
      tile_columns[tile*ENGINE_LANES+:ENGINE_LANES] = {ENGINE_LANES{flip_tile[tile]}};
    end
  end

  // PLANES
  logic [N-1:0] toggles[N];
  logic [WRITES_PER_BLOCK-1:0] fill_groups;

  assign fill_groups = fill_write ? WRITES_PER_BLOCK'(1) << fill_group : '0;

  always_comb begin
    for (int row = 0; row < N; row++) begin
      toggles[row] = (flip_tile[row>>LANE_BITS] ? row_lane_toggles[row&LANE_LAST] : '0)
          | ({TILES{column_lane_toggles[row]}} & tile_columns);
    end
  end

  // Marks change only at fill. Each row group has its own clock gate, which
  // saves a load mux on every mark flop.
  for (genvar group = 0; group < WRITES_PER_BLOCK; group++) begin : g_group
    logic group_clk;
    logic [ROWS_PER_WRITE-1:0][N-1:0] group_marks;

    cfec_clock_gate u_gate (
        .clk        (clk),
        .enable     (fill_groups[group]),
        .test_enable(1'b0),
        .gated_clk  (group_clk)
    );

    always_ff @(posedge group_clk) begin
      group_marks <= fill_marks;
    end

    for (genvar offset = 0; offset < ROWS_PER_WRITE; offset++) begin : g_offset
      assign marks[group*ROWS_PER_WRITE+offset] = group_marks[offset];
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < N; row++) begin
      if (fill_groups[row>>OFFSET_BITS]) begin
        flips[row] <= '0;
      end else begin
        flips[row] <= flips[row] ^ toggles[row];
      end
    end
  end

  // LOOKUP SELECTS
  always_comb begin
    row_marks = '0;
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      for (int tile = 0; tile < TILES; tile++) begin
        if (row_tile[tile]) begin
          row_marks[lane] |= marks[tile*ENGINE_LANES+lane];
        end
      end
    end
  end

  // A column lookup takes the tile's lane bits out of every row
  logic [N-1:0][ENGINE_LANES-1:0] column_tile_marks;

  always_comb begin
    column_tile_marks = '0;
    for (int row = 0; row < N; row++) begin
      for (int tile = 0; tile < TILES; tile++) begin
        if (column_tile[tile]) begin
          column_tile_marks[row] |= marks[row][tile*ENGINE_LANES+:ENGINE_LANES];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      for (int row = 0; row < N; row++) begin
        column_marks[lane][row] = column_tile_marks[row][lane];
      end
    end
  end

  // DRAIN SELECT
  always_comb begin
    drain_flips = '0;
    for (int group = 0; group < WRITES_PER_BLOCK; group++) begin
      if (drain_group[group]) begin
        for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
          drain_flips[offset] |= flips[group*ROWS_PER_WRITE+offset];
        end
      end
    end
  end

endmodule
