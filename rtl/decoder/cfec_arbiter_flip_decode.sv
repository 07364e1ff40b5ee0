// Lanes of one tile that the flips of one decode land on, for one part.
module cfec_arbiter_flip_decode
  import cfec_pkg::*;
#(
    parameter logic ROW_PART = 1'b1
) (
    input  logic [             1:0] flip_valid,
    input  logic [             1:0] flip_row_part,
    input  row_t [             1:0] flip_offset,
    input  logic [             2:0] tile,
    output logic [ENGINE_LANES-1:0] lanes
);

  localparam int LANE_W = $clog2(ENGINE_LANES);

  // An entry is tile * ENGINE_LANES + lane, so the offset splits into tile and lane
  logic [1:0][ENGINE_LANES-1:0] lane_hot;
  logic [1:0] on_tile;

  for (genvar index = 0; index < 2; index++) begin : g_flip
    assign on_tile[index] = flip_valid[index] && flip_row_part[index] == ROW_PART
        && flip_offset[index][ROW_W-1:LANE_W] == tile;

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      assign lane_hot[index][lane] = on_tile[index]
          && flip_offset[index][LANE_W-1:0] == LANE_W'(lane);
    end
  end

  assign lanes = lane_hot[0] | lane_hot[1];

endmodule
