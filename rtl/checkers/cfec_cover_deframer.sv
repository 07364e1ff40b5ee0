// Cover points of blocks that meet no open frame or cut one short.
module cfec_cover_deframer (
    input logic clk,
    input logic rst_n,
    input logic dropped_beat,
    input logic packed_valid,
    input logic packed_close
);

  c_block_outside_frame :
  cover property (@(posedge clk) rst_n && dropped_beat);

  c_frame_cut_by_start :
  cover property (@(posedge clk) rst_n && packed_valid && packed_close);

endmodule

bind cfec_deframer cfec_cover_deframer u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .dropped_beat(dropped_beat),
    .packed_valid(packed_valid),
    .packed_close(packed_close)
);
