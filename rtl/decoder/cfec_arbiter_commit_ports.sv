// Flip and crossing-update ports of one part of one bank, taken in lane order.
module cfec_arbiter_commit_ports
  import cfec_pkg::*;
#(
    parameter  int BANK    = 0,
    parameter  int PART    = FLIP_ROW_PART,
    localparam int COUNT_W = $clog2(COMMIT_BUDGET + 1)
) (
    input logic [ENGINE_LANES-1:0] admitted,  // lanes that hold ports
    input logic [ENGINE_LANES-1:0] applying,  // lanes whose flips land, all admitted
    input logic [ENGINE_LANES-1:0][1:0] flip_valid,
    input logic [ENGINE_LANES-1:0][1:0] flip_row_part,
    input row_t [ENGINE_LANES-1:0][1:0] flip_offset,
    input logic [ENGINE_LANES-1:0][COUNT_W-1:0] first_port,  // flips of this part in lower lanes
    input logic [2:0] tile,
    output logic [COMMIT_BUDGET-1:0] port_valid,
    output row_t [COMMIT_BUDGET-1:0] port_row,
    output row_t [COMMIT_BUDGET-1:0] port_column,
    output logic [COMMIT_BUDGET-1:0] cross_valid,
    output row_t [COMMIT_BUDGET-1:0] cross_entry,
    output synd_t [COMMIT_BUDGET-1:0] cross_syndrome
);

  localparam logic ROW_PART = PART == FLIP_ROW_PART;
  localparam int FLIPS = 2 * ENGINE_LANES;
  localparam int TABLE_BASE = ROW_PART ? 0 : N;  // column-part flips are bits of W(b)

  // FLIP DECODE
  // Flip j of a lane takes the port after the ports of the lanes below and of
  // its own earlier flips in this part. Ports follow the admitted lanes, so
  // only the valid bits wait for the lanes that apply.
  logic  [FLIPS-1:0][COMMIT_BUDGET-1:0] port_hot;
  logic  [FLIPS-1:0]                    flip_applying;
  row_t  [FLIPS-1:0]                    flip_row;
  row_t  [FLIPS-1:0]                    flip_column;
  row_t  [FLIPS-1:0]                    flip_entry;
  synd_t [FLIPS-1:0]                    flip_syndrome;

  for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
    row_t entry;
    synd_t entry_syndrome;
    logic [1:0] in_part;
    logic [COUNT_W-1:0] second_port;

    assign entry = row_t'({tile, (ROW_W - 3)'(lane)});
    assign entry_syndrome = POSITION_SYNDROMES[TABLE_BASE+int'(entry)];

    for (genvar index = 0; index < 2; index++) begin : g_part
      assign in_part[index] = admitted[lane] && flip_valid[lane][index]
          && flip_row_part[lane][index] == ROW_PART;
    end

    assign second_port = first_port[lane] + COUNT_W'(in_part[0]);

    for (genvar index = 0; index < 2; index++) begin : g_flip
      localparam int FLIP = 2 * lane + index;

      for (genvar port = 0; port < COMMIT_BUDGET; port++) begin : g_port_hot
        assign port_hot[FLIP][port] = in_part[index]
            && (index == 0 ? first_port[lane] : second_port) == COUNT_W'(port);
      end

      assign flip_applying[FLIP] = applying[lane];
      assign flip_row[FLIP] = ROW_PART ? entry : flip_offset[lane][index];
      assign flip_column[FLIP] = ROW_PART ? flip_offset[lane][index] : entry;
      assign flip_entry[FLIP] = flip_offset[lane][index];
      assign flip_syndrome[FLIP] = entry_syndrome;
    end
  end

  // PORT SELECT
  // Ports of one part never collide, so every port ORs its decoded flips.
  for (genvar port = 0; port < COMMIT_BUDGET; port++) begin : g_port
    logic [FLIPS-1:0] hot;

    for (genvar flip = 0; flip < FLIPS; flip++) begin : g_hot
      assign hot[flip] = port_hot[flip][port];
    end

    assign port_valid[port]  = |(hot & flip_applying);
    // W(b) of bank 0 has no pair below it in the window
    assign cross_valid[port] = (ROW_PART || BANK != 0) && port_valid[port];

    for (genvar bit_index = 0; bit_index < ROW_W; bit_index++) begin : g_row_bit
      logic [FLIPS-1:0] row_bits;
      logic [FLIPS-1:0] column_bits;
      logic [FLIPS-1:0] entry_bits;

      for (genvar flip = 0; flip < FLIPS; flip++) begin : g_flip
        assign row_bits[flip] = flip_row[flip][bit_index];
        assign column_bits[flip] = flip_column[flip][bit_index];
        assign entry_bits[flip] = flip_entry[flip][bit_index];
      end

      assign port_row[port][bit_index] = |(hot & row_bits);
      assign port_column[port][bit_index] = |(hot & column_bits);
      assign cross_entry[port][bit_index] = |(hot & entry_bits);
    end

    for (genvar bit_index = 0; bit_index < SYND_W; bit_index++) begin : g_syndrome_bit
      logic [FLIPS-1:0] syndrome_bits;

      for (genvar flip = 0; flip < FLIPS; flip++) begin : g_flip
        assign syndrome_bits[flip] = flip_syndrome[flip][bit_index];
      end

      assign cross_syndrome[port][bit_index] = |(hot & syndrome_bits);
    end
  end

endmodule
