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

    input logic                     flip_apply,         // issue slot, out of reset
    input logic [              2:0] flip_tile,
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
  localparam int OFFSET_BITS = $clog2(ROWS_PER_WRITE);
  localparam row_t LANE_MASK = row_t'(ENGINE_LANES - 1);

  logic [N-1:0] marks[N];
  logic [N-1:0] flips[N];

  // PORT DECODE
  // Flip ports come from registers, so the issue slot is the only late term.
  // Each port is decoded once into a lane one-hot, held per lane over the
  // ports, and a position one-hot.
  logic [ENGINE_LANES-1:0][COMMIT_BUDGET-1:0] row_flip_lanes;
  logic [ENGINE_LANES-1:0][COMMIT_BUDGET-1:0] column_flip_lanes;
  logic [COMMIT_BUDGET-1:0][N-1:0] row_flip_columns;
  logic [COMMIT_BUDGET-1:0][N-1:0] column_flip_rows;

  for (genvar port = 0; port < COMMIT_BUDGET; port++) begin : g_port
    assign row_flip_columns[port] = N'(1) << row_flip_column[port];
    assign column_flip_rows[port] = N'(1) << column_flip_row[port];

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      assign row_flip_lanes[lane][port] = flip_apply && row_flip_valid[port]
          && (row_flip_row[port] & LANE_MASK) == row_t'(lane);
      assign column_flip_lanes[lane][port] = flip_apply && column_flip_valid[port]
          && (column_flip_column[port] & LANE_MASK) == row_t'(lane);
    end
  end

  // TOGGLES BY LANE
  // A row-part flip hits row tile*ENGINE_LANES + lane of the flip tile and a
  // column-part flip the same column of its row, so the ports are merged per
  // lane first.
  logic [ENGINE_LANES-1:0][N-1:0] row_lane_toggles;
  logic [ENGINE_LANES-1:0][N-1:0] column_lane_toggles;

  for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_toggle_lane
    cfec_window_select #(
        .WIDTH(N),
        .TERMS(COMMIT_BUDGET)
    ) u_row_toggles (
        .select(row_flip_lanes[lane]),
        .terms (row_flip_columns),
        .result(row_lane_toggles[lane])
    );

    cfec_window_select #(
        .WIDTH(N),
        .TERMS(COMMIT_BUDGET)
    ) u_column_toggles (
        .select(column_flip_lanes[lane]),
        .terms (column_flip_rows),
        .result(column_lane_toggles[lane])
    );
  end

  // TOGGLES BY BIT
  // Every flip of a clock has the same tile. The tile is applied here and not
  // in the flip rows, because each tile bit reaches 4,096 bits of the slot at
  // full size, and only inside this module can mapping buffer that fan-out.
  logic [TILES-1:0] tile_hot;
  logic [N-1:0][N-1:0] toggles;

  assign tile_hot = TILES'(1) << flip_tile;

  always_comb begin
    for (int row = 0; row < N; row++) begin
      for (int column = 0; column < N; column++) begin
        toggles[row][column] = tile_hot[row>>LANE_BITS]
            && row_lane_toggles[row%ENGINE_LANES][column]
            || tile_hot[column>>LANE_BITS] && column_lane_toggles[column%ENGINE_LANES][row];
      end
    end
  end

  // MARKS
  // Marks change only at fill. Each row group has its own clock gate, which
  // saves a load mux on every mark flop.
  logic [WRITES_PER_BLOCK-1:0] fill_groups;

  for (genvar group = 0; group < WRITES_PER_BLOCK; group++) begin : g_group
    logic group_clk;
    logic [ROWS_PER_WRITE-1:0][N-1:0] group_marks;

    assign fill_groups[group] = fill_write && fill_group == GROUP_W'(group);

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

  // FLIP ROWS
  for (genvar row = 0; row < N; row++) begin : g_row
    cfec_window_flip_row u_row (
        .clk    (clk),
        .clear  (fill_groups[row>>OFFSET_BITS]),
        .toggles(toggles[row]),
        .flips  (flips[row])
    );
  end

  // LOOKUP SELECTS
  // A row lookup takes row tile*ENGINE_LANES + lane, and a column lookup takes
  // column tile*ENGINE_LANES + lane out of every row.
  logic [ENGINE_LANES-1:0][TILES-1:0][N-1:0] row_terms;
  logic [ENGINE_LANES-1:0][TILES-1:0][N-1:0] column_terms;

  always_comb begin
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      for (int tile = 0; tile < TILES; tile++) begin
        row_terms[lane][tile] = marks[tile*ENGINE_LANES+lane];
        for (int row = 0; row < N; row++) begin
          column_terms[lane][tile][row] = marks[row][tile*ENGINE_LANES+lane];
        end
      end
    end
  end

  for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lookup_lane
    cfec_window_select #(
        .WIDTH(N),
        .TERMS(TILES)
    ) u_row_lookup (
        .select(row_tile),
        .terms (row_terms[lane]),
        .result(row_marks[lane])
    );

    cfec_window_select #(
        .WIDTH(N),
        .TERMS(TILES)
    ) u_column_lookup (
        .select(column_tile),
        .terms (column_terms[lane]),
        .result(column_marks[lane])
    );
  end

  // DRAIN SELECT
  logic [ROWS_PER_WRITE-1:0][WRITES_PER_BLOCK-1:0][N-1:0] drain_terms;

  always_comb begin
    for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
      for (int group = 0; group < WRITES_PER_BLOCK; group++) begin
        drain_terms[offset][group] = flips[group*ROWS_PER_WRITE+offset];
      end
    end
  end

  for (genvar offset = 0; offset < ROWS_PER_WRITE; offset++) begin : g_drain_offset
    cfec_window_select #(
        .WIDTH(N),
        .TERMS(WRITES_PER_BLOCK)
    ) u_drain (
        .select(drain_group),
        .terms (drain_terms[offset]),
        .result(drain_flips[offset])
    );
  end

endmodule
