// One-port RAM with a registered read port.
module cfec_ram_1p #(
    parameter  int DEPTH         = 64,
    parameter  int WIDTH         = 32,
    localparam int ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  // MACRO SHAPES
  // Arrays above FLOP_LIMIT bits go to the platform's one-port macros under
  // synthesis. The tiling with the fewest macros that still uses half of their
  // bits is taken, and the smaller macro area (square microns) breaks a tie.
  localparam int FLOP_LIMIT = 4096;
  localparam int MACROS = 9;
  localparam int MACRO_DEPTHS[MACROS] = '{64, 256, 256, 256, 2048, 128, 64, 64, 64};
  localparam int MACRO_WIDTHS[MACROS] = '{256, 256, 32, 34, 39, 64, 21, 25, 28};
  localparam int MACRO_AREAS[MACROS] = '{1517, 2752, 344, 365, 3354, 344, 56, 67, 75};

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
    $error("cfec_ram_1p: %0d words of %0d bits is not a RAM shape", DEPTH, WIDTH);
  end

  // FLOPS OR BEHAVIOURAL MODEL
  // Read data after a write is undefined, as in the macros. It is driven with X
  // so that a test which relies on it sees random data.
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_enable) begin
          memory[address] <= write_data;
          read_data <= 'x;
        end else begin
          read_data <= memory[address];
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
          "cfec_ram_1p: no macro tiling of %0d words of %0d bits uses half of its bits",
          DEPTH,
          WIDTH
      );
    end

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_address;
    logic [PADDED_WIDTH-1:0] padded_write_data;
    logic [PADDED_WIDTH-1:0] row_read_data[ROWS];
    logic [ROWS-1:0] row_enable;

    assign padded_write_data = PADDED_WIDTH'(write_data);

    // DEPTH TILING
    if (ROWS > 1) begin : g_rows
      localparam int ROW_WIDTH = $clog2(ROWS);
      logic [ROW_WIDTH-1:0] row;
      logic [ROW_WIDTH-1:0] read_row;

      assign macro_address = address[MACRO_ADDRESS_WIDTH-1:0];
      assign row = address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_enable
        assign row_enable[r] = enable && row == ROW_WIDTH'(r);
      end

      always_ff @(posedge clk) begin
        if (enable && !write_enable) begin
          read_row <= row;
        end
      end

      assign read_data = row_read_data[read_row][WIDTH-1:0];

    end else begin : g_one_row
      assign macro_address = MACRO_ADDRESS_WIDTH'(address);
      assign row_enable = enable;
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
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          4: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
        endcase
      end
    end
  end

endmodule
