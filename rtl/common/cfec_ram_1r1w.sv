// One-read one-write RAM with a registered read port.
module cfec_ram_1r1w #(
    parameter  int DEPTH         = 64,
    parameter  int WIDTH         = 32,
    localparam int ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data
);

  // MACRO SHAPES
  // Arrays above FLOP_LIMIT bits go to the platform's register files under
  // synthesis. The tiling with the fewest macros that still uses half of their
  // bits is taken, and the smaller macro area (square microns) breaks a tie.
  localparam int FLOP_LIMIT = 4096;
  localparam int MACROS = 3;
  localparam int MACRO_DEPTHS[MACROS] = '{128, 64, 32};
  localparam int MACRO_WIDTHS[MACROS] = '{64, 64, 46};
  localparam int MACRO_AREAS[MACROS] = '{275, 229, 82};

  function automatic int best_macro();
    int best = -1;
    int best_count = 0;
    int best_area = 0;
    for (int macro = 0; macro < MACROS; macro++) begin
      int count = ((DEPTH + MACRO_DEPTHS[macro] - 1) / MACRO_DEPTHS[macro])
          * ((WIDTH + MACRO_WIDTHS[macro] - 1) / MACRO_WIDTHS[macro]);
      int area = count * MACRO_AREAS[macro];
      if (2 * DEPTH * WIDTH >= count * MACRO_DEPTHS[macro] * MACRO_WIDTHS[macro]
          && (best < 0 || count < best_count || (count == best_count && area < best_area))) begin
        best = macro;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int BITS = DEPTH * WIDTH;
`ifdef SYNTHESIS
  localparam bit SYNTHESIS_VIEW = 1'b1;
`else
  localparam bit SYNTHESIS_VIEW = 1'b0;
`endif
  localparam bit USE_MACROS = SYNTHESIS_VIEW && BITS > FLOP_LIMIT;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_shape
    $error("cfec_ram_1r1w: %0d words of %0d bits is not a RAM shape", DEPTH, WIDTH);
  end

  // FLOPS OR BEHAVIOURAL MODEL
  // A read of the word written in the same clock returns undefined data, as in
  // the register files. It is driven with X so that a test which relies on it
  // sees random data.
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable) begin
        if (write_enable && write_address == read_address) begin
          read_data <= 'x;
        end else begin
          read_data <= memory[read_address];
        end
      end
    end

  end else begin : g_macros
    localparam int FOUND = best_macro();
    localparam int MACRO = FOUND < 0 ? 0 : FOUND;
    localparam int MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    if (FOUND < 0) begin : g_no_tiling
      $error(
          "cfec_ram_1r1w: no macro tiling of %0d words of %0d bits uses half of its bits",
          DEPTH,
          WIDTH
      );
    end

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_read_address;
    logic [MACRO_ADDRESS_WIDTH-1:0] macro_write_address;
    logic [PADDED_WIDTH-1:0] padded_write_data;
    logic [PADDED_WIDTH-1:0] row_read_data[ROWS];
    logic [ROWS-1:0] row_read_enable;
    logic [ROWS-1:0] row_write_enable;

    assign padded_write_data = PADDED_WIDTH'(write_data);

    // DEPTH TILING
    if (ROWS > 1) begin : g_rows
      localparam int ROW_WIDTH = $clog2(ROWS);
      logic [ROW_WIDTH-1:0] read_row;
      logic [ROW_WIDTH-1:0] write_row;
      logic [ROW_WIDTH-1:0] last_read_row;

      assign macro_read_address = read_address[MACRO_ADDRESS_WIDTH-1:0];
      assign macro_write_address = write_address[MACRO_ADDRESS_WIDTH-1:0];
      assign read_row = read_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign write_row = write_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_enable
        assign row_read_enable[r]  = read_enable && read_row == ROW_WIDTH'(r);
        assign row_write_enable[r] = write_enable && write_row == ROW_WIDTH'(r);
      end

      always_ff @(posedge clk) begin
        if (read_enable) begin
          last_read_row <= read_row;
        end
      end

      assign read_data = row_read_data[last_read_row][WIDTH-1:0];

    end else begin : g_one_row
      assign macro_read_address = MACRO_ADDRESS_WIDTH'(read_address);
      assign macro_write_address = MACRO_ADDRESS_WIDTH'(write_address);
      assign row_read_enable = read_enable;
      assign row_write_enable = write_enable;
      assign read_data = row_read_data[0][WIDTH-1:0];
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_write_data;
        logic [MACRO_WIDTH-1:0] tile_read_data;

        assign tile_write_data = padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read_enable[r]),
                .raddr_in (macro_read_address),
                .rdata_out(tile_read_data),
                .wclk     (clk),
                .wen_in   (row_write_enable[r]),
                .waddr_in (macro_write_address),
                .wdata_in (tile_write_data),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read_enable[r]),
                .raddr_in (macro_read_address),
                .rdata_out(tile_read_data),
                .wclk     (clk),
                .wen_in   (row_write_enable[r]),
                .waddr_in (macro_write_address),
                .wdata_in (tile_write_data),
                .wmask_in ('1)
            );
          end
          2: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_read_enable[r]),
                .raddr_in (macro_read_address),
                .rdata_out(tile_read_data),
                .wclk     (clk),
                .wen_in   (row_write_enable[r]),
                .waddr_in (macro_write_address),
                .wdata_in (tile_write_data),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end
  end

endmodule
